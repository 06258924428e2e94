rtl/pkg/clm_pkg.sv
rtl/crypto/clm_crypto_pkg.sv
-F rtl/lib/lib.f
-F rtl/rx_reorder/rx_reorder.f
dv/chk/clm_rx_reorder_chk.sv
dv/chk/clm_rx_reorder_prf_chk.sv
dv/chk/clm_rx_reorder_step_prf_chk.sv
dv/chk/clm_rx_replay_lane_chk.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/chk/clm_ram_sp_chk.sv
dv/chk/clm_arb_rr_chk.sv
dv/unit/clm_rx_reorder/ror_model.sv
dv/unit/clm_rx_reorder/tb_clm_rx_reorder.sv
