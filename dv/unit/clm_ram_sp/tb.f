+define+SYNTHESIS
dv/unit/clm_ram_sp/asap7_macro_models.sv
rtl/lib/clm_ram_sp.sv
dv/chk/clm_ram_sp_chk.sv
dv/unit/clm_ram_sp/tb_clm_ram_sp.sv
