clm_rx_reorder_pkg.sv
clm_rx_reorder_step.sv
clm_rx_replay_lane.sv
clm_rx_replay_mux.sv
clm_rx_reorder_out.sv
clm_rx_reorder.sv
