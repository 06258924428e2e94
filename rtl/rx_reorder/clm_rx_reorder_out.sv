// Receive reorder completion queues

module clm_rx_reorder_out
  import clm_pkg::*;
  import clm_crypto_pkg::*;
  import clm_rx_reorder_pkg::*;
#(
    parameter int unsigned STALE_DEPTH   = 4,
    parameter int unsigned RELEASE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Drain results of an earlier setup, completed as flushed
    input  logic                                   ror_out_stale_valid,
    input  release_entry_t                         ror_out_stale,
    output logic                                   out_ror_stale_ready,
    output logic           [$clog2(STALE_DEPTH):0] out_ror_stale_count,

    // In-order releases from the slot record read
    input  logic                                     ror_out_release_valid,
    input  release_entry_t                           ror_out_release,
    output logic                                     out_ror_release_ready,
    output logic           [$clog2(RELEASE_DEPTH):0] out_ror_release_count,

    // A release step holds the queue in this cycle, and room is left for it
    input logic ror_out_release_claim,
    input logic ror_out_release_credit,

    // Replay checks in release order
    output logic           ror_cry_replay_valid,
    input  logic           cry_ror_replay_ready,
    output replay_req_t    ror_cry_replay,
    input  logic           cry_ror_replay_answer_valid,
    input  replay_answer_e cry_ror_replay_answer,

    // Completions toward the DMA
    output logic    ror_dma_release_valid,
    input  logic    dma_ror_release_ready,
    output rx_cpl_t ror_dma_release
);

  logic           stale_out_valid;
  logic           stale_pop;
  release_entry_t stale_out;
  logic           release_in_valid;
  release_entry_t release_fifo_in;
  release_entry_t release_out;
  logic           release_out_valid;
  logic           release_out_ready;
  logic           release_check;
  replay_req_t    release_replay;

  clm_fifo #(
      .WIDTH($bits(release_entry_t)),
      .DEPTH(STALE_DEPTH)
  ) u_stale_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ror_out_stale_valid),
      .in_ready (out_ror_stale_ready),
      .in_data  (ror_out_stale),
      .out_valid(stale_out_valid),
      .out_ready(stale_pop),
      .out_data (stale_out),
      .count    (out_ror_stale_count)
  );

  // Move a stale result on in a cycle that no release step can claim
  assign stale_pop = stale_out_valid && !ror_out_release_valid && !ror_out_release_claim &&
                     ror_out_release_credit;

  // Queue released completions
  assign release_in_valid = ror_out_release_valid || stale_pop;
  assign release_fifo_in = ror_out_release_valid ? ror_out_release : stale_out;

  clm_fifo #(
      .WIDTH($bits(release_entry_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_in_valid),
      .in_ready (out_ror_release_ready),
      .in_data  (release_fifo_in),
      .out_valid(release_out_valid),
      .out_ready(release_out_ready),
      .out_data (release_out),
      .count    (out_ror_release_count)
  );

  // Check the PN of each decrypted MPDU against its pairwise slot and TID
  assign release_check = release_out.key.checked && (release_out.cpl.status == RXS_OK);
  assign release_replay = '{
          key_slot: KEY_SLOT_W'({release_out.cpl.station, release_out.key.key_id}),
          tid: release_out.cpl.tid,
          key_gen: release_out.key.key_gen,
          pn: release_out.key.pn
      };

  clm_rx_replay_lane u_replay (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_valid             (release_out_valid),
      .in_ready             (release_out_ready),
      .in_cpl               (release_out.cpl),
      .in_check             (release_check),
      .in_req               (release_replay),
      .lane_cry_replay_valid(ror_cry_replay_valid),
      .cry_lane_replay_ready(cry_ror_replay_ready),
      .lane_cry_replay      (ror_cry_replay),
      .cry_lane_answer_valid(cry_ror_replay_answer_valid),
      .cry_lane_answer      (cry_ror_replay_answer),
      .out_valid            (ror_dma_release_valid),
      .out_ready            (dma_ror_release_ready),
      .out_cpl              (ror_dma_release)
  );

endmodule
