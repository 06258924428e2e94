rtl/lib/clm_skid.sv
dv/chk/clm_skid_chk.sv
dv/unit/clm_skid/tb_clm_skid.sv
