rtl/pkg/clm_pkg.sv
-F rtl/lib/lib.f
-F rtl/rx_deagg/rx_deagg.f
dv/chk/clm_rx_deagg_chk.sv
dv/chk/clm_rx_deagg_scan_prf_chk.sv
dv/unit/clm_rx_deagg/tb_clm_rx_deagg.sv
