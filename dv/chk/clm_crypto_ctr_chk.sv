// Crypto counter pipeline checker

module clm_crypto_ctr_chk (
    input logic clk,
    input logic rst_n,
    input logic aes_done,
    input logic flight_mask_q,
    input logic mask_in_ready,
    input logic stream_in_ready
);

  // Credits keep room for every counter block result
  a_mask_room :
  assert property (@(posedge clk) disable iff (!rst_n) aes_done && flight_mask_q |-> mask_in_ready);

  a_stream_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aes_done && !flight_mask_q |-> stream_in_ready);

endmodule

bind clm_crypto_ctr clm_crypto_ctr_chk u_ctr_chk (.*);
