rtl/lib/clm_crc32_64.sv
dv/chk/clm_crc32_64_chk.sv
dv/unit/clm_crc32_64/tb_clm_crc32_64.sv
