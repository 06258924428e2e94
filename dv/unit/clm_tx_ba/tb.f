rtl/pkg/clm_pkg.sv
rtl/lib/clm_fifo.sv
rtl/lib/clm_ram_1r1w.sv
rtl/tx_ba/clm_tba_pkg.sv
rtl/tx_ba/clm_tba_fence.sv
rtl/tx_ba/clm_tba_merge.sv
rtl/tx_ba/clm_tba_bar.sv
rtl/tx_ba/clm_tba_advance.sv
rtl/tx_ba/clm_tba_offer.sv
rtl/tx_ba/clm_tba_cpl.sv
rtl/tx_ba/clm_tba_retry.sv
rtl/tx_ba/clm_tba_count.sv
rtl/tx_ba/clm_tba_life.sv
rtl/tx_ba/clm_tba_read.sv
rtl/tx_ba/clm_tba_records.sv
rtl/tx_ba/clm_tba_issue.sv
rtl/tx_ba/clm_tba_write.sv
rtl/tx_ba/clm_tx_ba.sv
dv/chk/clm_tx_ba_chk.sv
dv/unit/clm_tx_ba/tb_clm_tx_ba.sv
