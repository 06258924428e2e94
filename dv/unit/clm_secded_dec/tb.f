rtl/lib/clm_secded_dec.sv
dv/unit/clm_secded_dec/tb_clm_secded_dec.sv
