rtl/pkg/clm_pkg.sv
-F rtl/lib/lib.f
-F rtl/airtime/airtime.f
-F rtl/resp/resp.f
dv/chk/clm_resp_chk.sv
dv/unit/clm_resp/tb_clm_resp.sv
