[tasks]
medium

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL clm_pkg.sv clm_fifo.sv clm_ram_1r1w.sv clm_ca_tsf.sv clm_ca_backoff.sv clm_ca_drr.sv clm_ca_airtime.sv clm_ca_txop.sv clm_ca_ctrl.sv clm_ca_exchange.sv clm_chan_access.sv clm_chan_access_prf.sv --top clm_chan_access -G SMALL_BUILD=1
prep -top clm_chan_access

[files]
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
dv/formal/clm_chan_access_prf.sv
