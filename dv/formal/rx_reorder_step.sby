[tasks]
step

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/pkg/clm_pkg.sv rtl/rx_reorder/clm_rx_reorder_pkg.sv rtl/rx_reorder/clm_rx_reorder_step.sv clm_rx_reorder_step_prf.sv --top clm_rx_reorder_step -G WINDOW=8
prep -top clm_rx_reorder_step

[files]
rtl
dv/formal/clm_rx_reorder_step_prf.sv
