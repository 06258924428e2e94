// Crypto unit test, small build

module tb_clm_crypto_small;

  tb_clm_crypto #(.SMALL_BUILD(1'b1)) u_bench ();

endmodule
