rtl/pkg/clm_pkg.sv
-F rtl/lib/lib.f
-F rtl/stage/stage.f
dv/chk/clm_fifo_chk.sv
dv/chk/clm_ram_sp_chk.sv
dv/chk/clm_stage_chk.sv
dv/unit/clm_stage/tb_clm_stage.sv
dv/unit/clm_stage_small/tb_clm_stage_small.sv
