// Staging unit test, small build

module tb_clm_stage_small;

  tb_clm_stage #(.SMALL_BUILD(1'b1)) u_bench ();

endmodule
