# Corner and wiring report of the finished layout

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set handle [open $report_file w]
puts $handle "design $::env(DESIGN_NAME)"
close $handle

proc write_lines {report_file args} {
    set handle [open $report_file a]
    foreach line $args { puts $handle $line }
    close $handle
}

proc write_checks {report_file title args} {
    write_lines $report_file $title
    report_checks {*}$args >> $report_file
}

# Write the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        write_checks $report_file "corner $corner $check" -path_delay $delay -corner $corner -format slack_only
    }
}

# List ports and pins that the constraints leave untimed
write_lines $report_file "constraint check"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock >> $report_file
write_lines $report_file "constraint check end"

# Find the set and clear pins of the registers that are not tied off
proc tied_off {pin} {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} { return 0 }
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
        if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} { return 1 }
    }
    return 0
}
set reset_pins {}
foreach pin [all_registers -async_pins] {
    if {![tied_off $pin]} { lappend reset_pins $pin }
}

# Count the pins with a recovery and a removal check at each corner, so that
# a pin left unchecked shows, and write the worst slack and path of each
write_lines $report_file "reset check" "reset pins [llength $reset_pins]"
foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
        set checked 0
        set worst none
        if {[llength $reset_pins] > 0} {
            foreach path_end [find_timing_paths -to $reset_pins -path_delay $delay -corner $corner \
                                  -group_path_count 10000000 -endpoint_path_count 1] {
                incr checked
                set slack [get_property $path_end slack]
                if {$worst eq "none" || $slack < $worst} { set worst $slack }
            }
        }
        if {$worst ne "none"} { set worst [format %.1f $worst] }
        write_lines $report_file "corner $corner $check checked $checked worst $worst"
    }
}
foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
        write_checks $report_file "worst $corner $check path" -path_group asynchronous -path_delay $delay -corner $corner \
            -fields {slew fanout}
    }
}
write_lines $report_file "reset check end"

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

write_lines $report_file "signal nets $signal_nets" "unrouted nets $unrouted" "wiring faults $wiring_faults"
