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
# A unit's rst_n is the synchronized reset, driven from the second flop of the
# reset synchronizer, so it takes the port budget of a data input and its
# release is a recovery and removal check at every clear pin. Synthesis and
# placement see its net unbuffered, so the false path below holds it out of
# them, and the layout lifts it at the start of the clock-tree step
# (syn/reset_release.tcl). Only hem_top keeps the false path, because there
# rst_n is the chip reset, asserted asynchronously and released through the
# synchronizer.
set reset_port [get_ports rst_n]
set_input_delay -max $port_max_delay -clock clk $reset_port
set_input_delay -min $port_min_delay -clock clk $reset_port
set_false_path -from $reset_port

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $reset_port]
set_load 2.0 [all_outputs]
