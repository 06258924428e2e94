clm_tba_pkg.sv
clm_tba_fence.sv
clm_tba_merge.sv
clm_tba_bar.sv
clm_tba_advance.sv
clm_tba_offer.sv
clm_tba_cpl.sv
clm_tba_retry.sv
clm_tba_count.sv
clm_tba_life.sv
clm_tba_read.sv
clm_tba_records.sv
clm_tba_issue.sv
clm_tba_write.sv
clm_tx_ba.sv
