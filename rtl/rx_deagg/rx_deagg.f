clm_rx_deagg_pkg.sv
clm_rx_deagg_tables.sv
clm_rx_deagg_scan.sv
clm_rx_deagg_parse.sv
clm_rx_deagg_commit.sv
clm_rx_deagg.sv
