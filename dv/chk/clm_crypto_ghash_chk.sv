// GHASH unit checker

module clm_crypto_ghash_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic busy
);

  // A block starts only on an idle unit and takes four cycles
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy && !start);

  a_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy [* 3] ##1 !busy);

endmodule

bind clm_crypto_ghash clm_crypto_ghash_chk u_ghash_chk (.*);
