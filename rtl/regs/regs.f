clm_regs_pkg.sv
clm_regs_coalesce.sv
clm_regs_ecc.sv
clm_regs_tbl.sv
clm_regs_count.sv
clm_regs_cfg.sv
clm_regs_irq.sv
clm_regs_window.sv
clm_regs.sv
