rtl/lib/clm_fifo.sv
dv/chk/clm_fifo_chk.sv
dv/unit/clm_fifo/tb_clm_fifo.sv
