# Buffer high-fanout nets of the synthesized netlist and time it again

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
    [glob $lib_dir/fakeram*.lib] \
    [glob $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}
read_db $::env(ODB)
read_sdc $::env(REPO)/syn/constraint.sdc

# Place coarsely before buffering. repair_design buffers only placed cells,
# and the stock flow leaves nets of several hundred loads unbuffered until
# placement, which would hide every real path behind them.
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 \
  -site asap7sc7p5t
source $::env(FLOW_HOME)/platforms/asap7/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -skip_nesterov_place -density 0.6
estimate_parasitics -placement
set_max_fanout 24 [current_design]
repair_design
report_checks -path_delay max -path_group clk -group_path_count 3000 -endpoint_path_count 1 -format end
report_checks -path_delay max -path_group clk -group_path_count 12 -endpoint_path_count 1 -fields {fanout} -digits 1
report_wns
report_tns
