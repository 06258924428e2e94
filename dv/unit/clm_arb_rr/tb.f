rtl/lib/clm_arb_rr.sv
dv/chk/clm_arb_rr_chk.sv
dv/unit/clm_arb_rr/tb_clm_arb_rr.sv
