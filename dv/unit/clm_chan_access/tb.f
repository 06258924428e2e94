rtl/pkg/clm_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_ram_1r1w.sv
rtl/chan_access/clm_ca_tsf.sv
rtl/chan_access/clm_ca_backoff.sv
rtl/chan_access/clm_ca_drr.sv
rtl/chan_access/clm_ca_airtime.sv
rtl/chan_access/clm_ca_txop.sv
rtl/chan_access/clm_ca_ctrl.sv
rtl/chan_access/clm_ca_exchange.sv
rtl/chan_access/clm_chan_access.sv
dv/chk/clm_chan_access_chk.sv
dv/chk/clm_chan_access_prf_chk.sv
dv/unit/clm_chan_access/tb_clm_chan_access.sv
