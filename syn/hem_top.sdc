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

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
