clm_regs_coalesce.sv
clm_regs_ecc.sv
clm_regs_tbl.sv
clm_regs_count.sv
clm_regs.sv
