[tasks]
delimiter
units

[options]
mode prove
delimiter: depth 8
units: depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL clm_pkg.sv clm_crc8_delim.sv clm_rx_deagg_pkg.sv clm_rx_deagg_scan.sv clm_rx_deagg_scan_prf.sv --top clm_rx_deagg_scan
delimiter: chformal -assert -remove c:*start_with_length* c:*data_inside_mpdu* c:*helper_left*
units: chformal -assert -remove c:*start_at_good_delimiter* c:*nonht_start_legal* c:*reserve_after_good_start*
prep -top clm_rx_deagg_scan

[files]
rtl/pkg/clm_pkg.sv
rtl/lib/clm_crc8_delim.sv
rtl/rx_deagg/clm_rx_deagg_pkg.sv
rtl/rx_deagg/clm_rx_deagg_scan.sv
dv/formal/clm_rx_deagg_scan_prf.sv
