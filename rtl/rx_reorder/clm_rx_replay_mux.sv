// Receive replay port sharing

module clm_rx_replay_mux
  import clm_pkg::*;
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reorder release lane
    input  logic           ror_mux_replay_valid,
    output logic           mux_ror_replay_ready,
    input  replay_req_t    ror_mux_replay,
    output logic           mux_ror_answer_valid,
    output replay_answer_e mux_ror_answer,

    // Drain lane, MPDUs outside sessions
    input  logic           dma_mux_replay_valid,
    output logic           mux_dma_replay_ready,
    input  replay_req_t    dma_mux_replay,
    output logic           mux_dma_answer_valid,
    output replay_answer_e mux_dma_answer,

    // Crypto unit replay port
    output logic           mux_cry_replay_valid,
    input  logic           cry_mux_replay_ready,
    output replay_req_t    mux_cry_replay,
    input  logic           cry_mux_answer_valid,
    input  replay_answer_e cry_mux_answer
);

  localparam int unsigned ANSWER_STAGES = 2;

  logic                     drain_first_q;
  logic                     pick_drain;
  logic [ANSWER_STAGES-1:0] drain_taken_q;

  // Alternate when both lanes ask
  assign pick_drain = dma_mux_replay_valid && (drain_first_q || !ror_mux_replay_valid);
  assign mux_cry_replay_valid = ror_mux_replay_valid || dma_mux_replay_valid;
  assign mux_cry_replay = pick_drain ? dma_mux_replay : ror_mux_replay;
  assign mux_ror_replay_ready = cry_mux_replay_ready && !pick_drain;
  assign mux_dma_replay_ready = cry_mux_replay_ready && pick_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_first_q <= 1'b0;
    end else if (mux_cry_replay_valid && cry_mux_replay_ready) begin
      drain_first_q <= !pick_drain;
    end
  end

  // Route each answer to the lane whose check was taken two cycles before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_taken_q <= '0;
    end else begin
      drain_taken_q <= {drain_taken_q[ANSWER_STAGES-2:0], pick_drain};
    end
  end

  assign mux_ror_answer_valid = cry_mux_answer_valid && !drain_taken_q[ANSWER_STAGES-1];
  assign mux_dma_answer_valid = cry_mux_answer_valid && drain_taken_q[ANSWER_STAGES-1];
  assign mux_ror_answer = cry_mux_answer;
  assign mux_dma_answer = cry_mux_answer;

endmodule
