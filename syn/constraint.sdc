# 320 MHz, ASAP7 units are picoseconds

# The flow names the design, a unit or the whole block, in DESIGN_NAME
current_design $::env(DESIGN_NAME)

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets, separate minimum and maximum
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr $clk_period * 0.3] -clock clk $inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# The reset is released by an internal synchronizer, so its input path is
# not timed against clk.
set_false_path -from [get_ports rst_n]
