rtl/lib/clm_secded_enc.sv
dv/unit/clm_secded_enc/tb_clm_secded_enc.sv
