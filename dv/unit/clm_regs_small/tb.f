rtl/pkg/clm_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_ram_1r1w.sv
rtl/regs/clm_regs_pkg.sv
rtl/regs/clm_regs_coalesce.sv
rtl/regs/clm_regs_ecc.sv
rtl/regs/clm_regs_tbl.sv
rtl/regs/clm_regs_count.sv
rtl/regs/clm_regs_cfg.sv
rtl/regs/clm_regs_irq.sv
rtl/regs/clm_regs_window.sv
rtl/regs/clm_regs.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/chk/clm_regs_chk.sv
dv/chk/clm_regs_count_chk.sv
dv/unit/clm_regs/tb_clm_regs.sv
dv/unit/clm_regs_small/tb_clm_regs_small.sv
