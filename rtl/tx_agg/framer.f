clm_tx_agg_pkg.sv
clm_tx_framer_seq.sv
clm_tx_framer_asm.sv
clm_tx_framer.sv
