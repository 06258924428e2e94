// Crypto unit checker

module clm_crypto_chk
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic     open_q,
    input logic     reg_cry_tbl_wr_valid,
    input logic     cry_reg_tbl_wr_ready,
    input logic     agg_cry_tx_valid,
    input logic     cry_agg_tx_ready,
    input cry_in_t  agg_cry_tx,
    input logic     cry_stg_tx_valid,
    input logic     stg_cry_tx_ready,
    input cry_out_t cry_stg_tx,
    input logic     dma_cry_rx_valid,
    input logic     cry_dma_rx_ready,
    input cry_in_t  dma_cry_rx,
    input logic     cry_dma_rx_valid,
    input logic     dma_cry_rx_ready,
    input cry_out_t cry_dma_rx,
    input logic     agg_cry_pn_req_valid,
    input logic     cry_agg_pn_req_ready,
    input logic     cry_agg_pn_valid,
    input logic     ror_cry_replay_valid,
    input logic     cry_ror_replay_ready,
    input logic     cry_ror_replay_answer_valid
);

  // No port takes a transfer in reset or in the first cycle after it
  a_closed_in_reset :
  assert property (@(posedge clk) !open_q |->
                   !cry_agg_tx_ready && !cry_dma_rx_ready && !cry_reg_tbl_wr_ready &&
                   !cry_agg_pn_req_ready && !cry_ror_replay_ready);

  // Output beats hold until taken
  a_tx_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cry_stg_tx_valid && !stg_cry_tx_ready |=> cry_stg_tx_valid && $stable(
      cry_stg_tx
  ));

  a_rx_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cry_dma_rx_valid && !dma_cry_rx_ready |=> cry_dma_rx_valid && $stable(
      cry_dma_rx
  ));

  // Input beats hold until taken, as the specification requires of the sources
  a_tx_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_cry_tx_valid && !cry_agg_tx_ready |=> agg_cry_tx_valid && $stable(
      agg_cry_tx
  ));

  a_rx_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_cry_rx_valid && !cry_dma_rx_ready |=> dma_cry_rx_valid && $stable(
      dma_cry_rx
  ));

  // A frame has between one and five header beats, then body beats
  a_tx_first_beat_header :
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_cry_tx_valid && cry_agg_tx_ready && agg_cry_tx.last |=>
                   !agg_cry_tx_valid || agg_cry_tx.header);

  // Take-PN answers and replay answers come two cycles after the request
  a_pn_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   agg_cry_pn_req_valid && cry_agg_pn_req_ready |-> ##2 cry_agg_pn_valid);

  a_pn_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cry_agg_pn_valid |-> $past(
      agg_cry_pn_req_valid && cry_agg_pn_req_ready, 2
  ));

  a_replay_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ror_cry_replay_valid && cry_ror_replay_ready |->
                   ##2 cry_ror_replay_answer_valid);

  a_replay_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cry_ror_replay_answer_valid |-> $past(
      ror_cry_replay_valid && cry_ror_replay_ready, 2
  ));

endmodule

bind clm_crypto clm_crypto_chk #(.SMALL_BUILD(SMALL_BUILD)) u_crypto_chk (.*);
