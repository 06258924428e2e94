// Crypto output stage checker

module clm_crypto_out_chk (
    input logic clk,
    input logic rst_n,
    input logic item_take,
    input logic tail_take,
    input logic mac_valid,
    input logic mac_ready,
    input logic stream_ready
);

  // An item and a frame end are never taken together
  a_item_or_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !(item_take && tail_take));

  // A block takes its key stream and its MAC slot together
  a_block_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) stream_ready |-> mac_valid && mac_ready);

endmodule

bind clm_crypto_out clm_crypto_out_chk u_out_chk (.*);
