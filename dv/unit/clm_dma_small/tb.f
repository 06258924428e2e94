rtl/lint.vlt
rtl/pkg/clm_pkg.sv
rtl/crypto/clm_crypto_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_arb_rr.sv
rtl/lib/clm_ram_1r1w.sv
rtl/dma/clm_dma_land.sv
rtl/dma/clm_dma_ring.sv
rtl/dma/clm_dma_desc_rd.sv
rtl/dma/clm_dma_data_rd.sv
rtl/dma/clm_dma_rxbuf.sv
rtl/rx_reorder/clm_rx_replay_lane.sv
rtl/dma/clm_dma_rx_split.sv
rtl/dma/clm_dma_rx_pack.sv
rtl/dma/clm_dma_rx_burst.sv
rtl/dma/clm_dma_rx_drain.sv
rtl/dma/clm_dma_cpl_wr.sv
rtl/dma/clm_dma_axi.sv
rtl/dma/clm_dma.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_arb_rr_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/chk/clm_dma_chk.sv
dv/chk/clm_dma_rx_drain_chk.sv
dv/chk/clm_rx_replay_lane_chk.sv
dv/unit/clm_dma/tb_clm_dma.sv
dv/unit/clm_dma_small/tb_clm_dma_small.sv
