// AES unit checker

module clm_crypto_aes_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done
);

  // A block starts only on an idle unit and ends with one done pulse
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##[5:7] done);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

endmodule

bind clm_crypto_aes clm_crypto_aes_chk u_aes_chk (.*);
