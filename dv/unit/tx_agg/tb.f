rtl/pkg/clm_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_fifo_ram.sv
rtl/lib/clm_ram_1r1w.sv
rtl/lib/clm_crc32_64.sv
rtl/lib/clm_crc8_delim.sv
rtl/lib/clm_skid.sv
-F rtl/crypto/clm_crypto.f
-F rtl/tx_agg/tx_agg.f
dv/chk/clm_tx_framer_chk.sv
dv/chk/clm_fifo_ram_chk.sv
dv/chk/clm_tx_agg_chk.sv
dv/chk/clm_tx_build_chk.sv
dv/unit/tx_agg/tb_tx_agg.sv
