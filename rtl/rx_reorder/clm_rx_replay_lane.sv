// Receive replay check lane

module clm_rx_replay_lane
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Completions in order, each with its check
    input  logic        in_valid,
    output logic        in_ready,
    input  rx_cpl_t     in_cpl,
    input  logic        in_check,
    input  replay_req_t in_req,

    // Share of the replay port
    output logic           lane_cry_replay_valid,
    input  logic           cry_lane_replay_ready,
    output replay_req_t    lane_cry_replay,
    input  logic           cry_lane_answer_valid,
    input  replay_answer_e cry_lane_answer,

    // Completions with the answer applied
    output logic    out_valid,
    input  logic    out_ready,
    output rx_cpl_t out_cpl
);

  localparam int unsigned ANSWER_STAGES = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 2;

  logic    [ANSWER_STAGES-1:0] stage_valid_q;
  logic    [ANSWER_STAGES-1:0] stage_check_q;
  rx_cpl_t                     stage_cpl_q          [ANSWER_STAGES];
  logic                        last_valid;
  logic                        last_check;
  rx_cpl_t                     last_cpl;
  logic                      room;
  logic                      move;
  logic    [$clog2(DEPTH):0] out_count;
  logic                      out_in_ready;
  logic    [    COUNT_W-1:0] in_flight;
  rx_cpl_t                   answered;

  // Reserve room for every completion waiting on an answer
  always_comb begin
    in_flight = COUNT_W'(out_count);
    for (int s = 0; s < ANSWER_STAGES; s++) begin
      in_flight = in_flight + COUNT_W'(stage_valid_q[s]);
    end
  end

  assign room = (in_flight < COUNT_W'(DEPTH));

  // Issue the check, or pass a completion that needs none
  assign lane_cry_replay_valid = in_valid && room && in_check;
  assign lane_cry_replay = in_req;
  assign move = in_valid && room && (!in_check || cry_lane_replay_ready);
  assign in_ready = move;

  // Wait for the answer, which comes two cycles after the check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_check_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[ANSWER_STAGES-2:0], move};
      stage_check_q <= {stage_check_q[ANSWER_STAGES-2:0], move && in_check};
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      stage_cpl_q[0] <= in_cpl;
    end
    for (int s = 1; s < ANSWER_STAGES; s++) begin
      if (stage_valid_q[s-1]) begin
        stage_cpl_q[s] <= stage_cpl_q[s-1];
      end
    end
  end

  assign last_valid = stage_valid_q[ANSWER_STAGES-1];
  assign last_check = stage_check_q[ANSWER_STAGES-1];
  assign last_cpl = stage_cpl_q[ANSWER_STAGES-1];

  // Apply the answer
  always_comb begin
    answered = last_cpl;
    if (last_check && cry_lane_answer_valid) begin
      case (cry_lane_answer)
        REPLAY_REPLAY:  answered.status = RXS_REPLAY;
        REPLAY_KEY_OLD: answered.status = RXS_KEY_OLD;
        default:        answered.status = last_cpl.status;
      endcase
    end
  end

  clm_fifo #(
      .WIDTH($bits(rx_cpl_t)),
      .DEPTH(DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (last_valid),
      .in_ready (out_in_ready),
      .in_data  (answered),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_cpl),
      .count    (out_count)
  );

endmodule
