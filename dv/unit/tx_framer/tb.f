rtl/pkg/clm_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_fifo_ram.sv
rtl/lib/clm_ram_1r1w.sv
rtl/lib/clm_crc32_64.sv
rtl/lib/clm_crc8_delim.sv
-F rtl/tx_agg/framer.f
dv/chk/clm_tx_framer_chk.sv
dv/chk/clm_fifo_ram_chk.sv
dv/unit/tx_framer/tb_tx_framer.sv
