rtl/lib/clm_rst_sync.sv
dv/chk/clm_rst_sync_chk.sv
dv/unit/clm_rst_sync/tb_clm_rst_sync.sv
