rtl/pkg/clm_pkg.sv
-F rtl/lib/lib.f
-F rtl/airtime/airtime.f
-F rtl/rx_deagg/rx_deagg.f
-F rtl/resp/resp.f
dv/chk/clm_rx_deagg_chk.sv
dv/chk/clm_resp_chk.sv
dv/unit/clm_rx_respond/tb_clm_rx_respond.sv
