rtl/lib/clm_fifo.sv
rtl/lib/clm_ram_1r1w.sv
rtl/lib/clm_fifo_ram.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/chk/clm_fifo_ram_chk.sv
dv/unit/clm_fifo_ram/tb_clm_fifo_ram.sv
