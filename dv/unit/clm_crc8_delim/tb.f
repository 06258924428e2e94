rtl/lib/clm_crc8_delim.sv
dv/unit/clm_crc8_delim/tb_clm_crc8_delim.sv
