// Receive reorder unit test, large build

module tb_clm_rx_reorder_large;

  tb_clm_rx_reorder #(.SMALL_BUILD(1'b0)) u_test ();

endmodule
