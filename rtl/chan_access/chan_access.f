clm_ca_tsf.sv
clm_ca_backoff.sv
clm_ca_drr.sv
clm_ca_airtime.sv
clm_chan_access.sv
