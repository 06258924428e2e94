// Host DMA unit test, small build

module tb_clm_dma_small;

  tb_clm_dma #(.SMALL_BUILD(1'b1)) u_tb ();

endmodule
