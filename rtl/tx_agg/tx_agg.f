clm_tx_agg_pkg.sv
clm_tx_framer_seq.sv
clm_tx_framer_asm.sv
clm_tx_framer.sv
clm_tx_plan_time.sv
clm_tx_plan_tables.sv
clm_tx_plan_sn.sv
clm_tx_plan_record.sv
clm_tx_plan_fit.sv
clm_tx_plan_desc.sv
clm_tx_plan_station.sv
clm_tx_plan_mpdu.sv
clm_tx_plan_seq.sv
clm_tx_plan.sv
clm_tx_plan_discard.sv
clm_tx_plan_air.sv
clm_tx_plan_store.sv
clm_tx_build_pack.sv
clm_tx_build_free.sv
clm_tx_build_hdr.sv
clm_tx_build_write.sv
clm_tx_build_fetch.sv
clm_tx_build_key.sv
clm_tx_build.sv
clm_tx_agg_lookup.sv
clm_tx_agg.sv
