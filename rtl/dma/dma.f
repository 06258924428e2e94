clm_dma_land.sv
clm_dma_ring.sv
clm_dma_desc_rd.sv
clm_dma_data_rd.sv
clm_dma_rxbuf.sv
clm_dma_rx_split.sv
clm_dma_rx_pack.sv
clm_dma_rx_burst.sv
clm_dma_rx_drain.sv
clm_dma_cpl_wr.sv
clm_dma_axi.sv
clm_dma.sv
