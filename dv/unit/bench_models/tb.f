rtl/pkg/clm_pkg.sv
dv/top/tb_air_pkg.sv
dv/top/tb_axi_mem.sv
dv/top/tb_phy_model.sv
dv/unit/bench_models/tb_bench_models.sv
