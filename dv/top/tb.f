-F rtl/clm_lmac.f
+incdir+dv/top
dv/chk/clm_airtime_chk.sv
dv/chk/clm_arb_rr_chk.sv
dv/chk/clm_chan_access_chk.sv
dv/chk/clm_crypto_chk.sv
dv/chk/clm_crypto_aes_chk.sv
dv/chk/clm_crypto_ghash_chk.sv
dv/chk/clm_crypto_front_chk.sv
dv/chk/clm_crypto_ctr_chk.sv
dv/chk/clm_crypto_out_chk.sv
dv/chk/clm_crypto_keys_chk.sv
dv/chk/clm_crc32_64_chk.sv
dv/chk/clm_dma_chk.sv
dv/chk/clm_dma_rx_drain_chk.sv
dv/chk/clm_rx_replay_lane_chk.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_fifo_ram_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/chk/clm_ram_sp_chk.sv
dv/chk/clm_regs_chk.sv
dv/chk/clm_regs_count_chk.sv
dv/chk/clm_resp_chk.sv
dv/chk/clm_rst_sync_chk.sv
dv/chk/clm_rx_deagg_chk.sv
dv/chk/clm_rx_reorder_chk.sv
dv/chk/clm_skid_chk.sv
dv/chk/clm_stage_chk.sv
dv/chk/clm_tx_agg_chk.sv
dv/chk/clm_tx_build_chk.sv
dv/chk/clm_tx_ba_chk.sv
dv/chk/clm_tx_framer_chk.sv
dv/chk/clm_lmac_cover_chk.sv
dv/chk/clm_lmac_chk.sv
dv/top/tb_air_pkg.sv
dv/top/tb_axi_mem.sv
dv/top/tb_phy_model.sv
dv/top/tb_top.sv
