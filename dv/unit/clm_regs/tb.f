rtl/pkg/clm_pkg.sv
rtl/regs/clm_regs_coalesce.sv
rtl/regs/clm_regs_ecc.sv
rtl/regs/clm_regs_tbl.sv
rtl/regs/clm_regs.sv
dv/chk/clm_regs_chk.sv
dv/unit/clm_regs/tb_clm_regs.sv
