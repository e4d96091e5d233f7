# Hronov-EME timing constraints

# Times are in picoseconds, the unit of the ASAP7 standard-cell Liberty files
set clock_period 2780

# Port budgets as shares of the period. The external register and wire take
# up to 30 % before an input arrives and need 30 % after an output leaves, so
# the block keeps 70 % for its own port logic. The minimum delays model a
# fast neighbour that changes a port just after the edge.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay [expr {0.02 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data inputs are every input but the clock and the reset
set data_inputs [all_inputs]
foreach port_name {clk rst_n} {
    set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $port_name]]
}

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

# Reset input
# The reset is asserted asynchronously and released through the two-flop reset
# synchronizer, so no path from the pin is timed. The synchronized reset net is
# timed as a recovery and removal check once it has been buffered.
set_false_path -from [get_ports rst_n]

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs [get_ports rst_n]]
set_load 2.0 [all_outputs]
