# Corner and wiring report of the finished layout

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set handle [open $report_file w]
puts $handle "design $::env(DESIGN_NAME)"
close $handle

# Write the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        set handle [open $report_file a]
        puts $handle "corner $corner $check"
        close $handle
        report_checks -path_delay $delay -corner $corner -format slack_only >> $report_file
    }
}

# List ports and pins that the constraints leave untimed
set handle [open $report_file a]
puts $handle "constraint check"
close $handle
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock >> $report_file
set handle [open $report_file a]
puts $handle "constraint check end"
close $handle

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} { continue }
    if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
    incr signal_nets
    if {[$net getWire] eq "NULL"} { incr unrouted }
}

# Count opens and dead ends in the metal
set wiring_faults [check_wiring]

set handle [open $report_file a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted"
puts $handle "wiring faults $wiring_faults"
close $handle
