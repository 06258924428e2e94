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

# Buffer before timing, since the netlist has no placement the wires count zero
repair_design
report_checks -path_delay max -path_group clk -group_path_count 20 -format end
report_checks -path_delay max -path_group clk -fields {fanout} -digits 1
report_wns
report_tns
