# Time the synthesized netlist at the slow corner

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
    [glob $lib_dir/fakeram*.lib] \
    [glob $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design clm_lmac
read_sdc $::env(REPO)/syn/constraint.sdc

# Report the worst paths and the summary
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {slew cap fanout} -digits 1
report_wns
report_tns
