clm_stage_mem.sv
clm_stage_enc64.sv
clm_stage_dec64.sv
clm_stage_scrub.sv
clm_stage_pool.sv
clm_stage_tx.sv
clm_stage_rx.sv
clm_stage_log.sv
clm_stage.sv
