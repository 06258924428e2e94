clm_tba_merge.sv
clm_tba_cpl.sv
clm_tba_retry.sv
clm_tx_ba.sv
