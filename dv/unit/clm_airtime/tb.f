rtl/pkg/clm_pkg.sv
rtl/airtime/clm_airtime_rate.sv
rtl/airtime/clm_airtime_div.sv
rtl/airtime/clm_airtime.sv
dv/chk/clm_airtime_chk.sv
dv/unit/clm_airtime/tb_clm_airtime_bench.sv
dv/unit/clm_airtime/tb_clm_airtime.sv
