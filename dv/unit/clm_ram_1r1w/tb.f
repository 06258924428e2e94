+define+SYNTHESIS
dv/unit/clm_ram_sp/asap7_macro_models.sv
rtl/lib/clm_ram_1r1w.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/unit/clm_ram_1r1w/tb_clm_ram_1r1w.sv
