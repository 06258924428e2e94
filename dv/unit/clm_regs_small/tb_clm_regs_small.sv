// Register block unit test, small build

module tb_clm_regs_small;

  tb_clm_regs #(.SMALL_BUILD(1'b1)) u_bench ();

endmodule
