// Event counter checker

module clm_regs_count_chk
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_active_q,
    input logic tx_push,
    input logic tx_in_ready,
    input logic tx_hold_valid_q,
    input logic tx_merge,
    input logic rx_push,
    input logic rx_in_ready,
    input logic rx_hold_valid_q,
    input logic rx_merge,
    input logic rx_room,
    input logic ba_push,
    input logic ba_in_ready,
    input logic pick_valid,
    input logic pick_read,
    input logic pick_clear,
    input logic read_pending_q,
    input logic clear_pending_q,
    input logic top_count_read_valid,
    input logic top_count_clear_valid,
    input logic top_count_clear_station_space,
    input logic count_top_read_done
);

  // Never drop an event: the held one moves on, or the new one merges into it
  a_tx_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_push && tx_hold_valid_q |-> tx_in_ready || tx_merge);

  a_rx_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_push && rx_hold_valid_q |-> rx_in_ready || rx_merge);

  // Take a receive event only when it can be queued or merged
  a_rx_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> rx_room);

  a_ba_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ba_push |-> ba_in_ready);

  // Leave the pipeline to the sweep after reset
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active_q |-> !pick_valid);

  a_no_host_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_active_q |-> !top_count_read_valid && !top_count_clear_valid);

  // Take one host request of each kind at a time
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> !top_count_read_valid);

  a_one_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_pending_q |-> !(top_count_clear_valid && top_count_clear_station_space));

  a_pick_one_host :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_read && pick_clear));

  // Answer a station read within the pipeline depth
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) pick_read |-> ##3 count_top_read_done);

endmodule

bind clm_regs_count clm_regs_count_chk u_count_chk (.*);
