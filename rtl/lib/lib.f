clm_fifo.sv
clm_fifo_ram.sv
clm_skid.sv
clm_arb_rr.sv
clm_crc32_64.sv
clm_crc8_delim.sv
clm_secded_enc.sv
clm_secded_dec.sv
clm_rst_sync.sv
clm_ram_sp.sv
clm_ram_1r1w.sv
