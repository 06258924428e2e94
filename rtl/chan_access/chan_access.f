clm_ca_tsf.sv
clm_ca_backoff.sv
clm_ca_drr.sv
clm_ca_airtime.sv
clm_ca_txop.sv
clm_ca_ctrl.sv
clm_ca_exchange.sv
clm_chan_access.sv
