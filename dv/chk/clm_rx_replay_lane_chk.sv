// Replay lane checker

module clm_rx_replay_lane_chk
  import clm_pkg::*;
  import clm_crypto_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       lane_cry_replay_valid,
    input logic       cry_lane_replay_ready,
    input logic       cry_lane_answer_valid,
    input logic       last_valid,
    input logic       last_check,
    input logic       out_in_ready,
    input logic       move,
    input logic       in_valid,
    input logic       in_check
);

  // Each answer meets the completion whose check was taken two cycles before
  a_answer_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cry_lane_answer_valid == (last_valid && last_check));

  // Room was reserved, so the output FIFO takes every completion
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> out_in_ready);

  // A check is asked only for a completion that needs one
  a_check_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lane_cry_replay_valid |-> (in_valid && in_check));

  // A completion that needs a check leaves only with its check taken
  a_move_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (move && in_check) |-> (lane_cry_replay_valid && cry_lane_replay_ready));

endmodule

bind clm_rx_replay_lane clm_rx_replay_lane_chk u_replay_lane_chk (.*);
