# Reset release timing from the clock tree on

# Lift the false path of the synchronized reset, so that the clock-tree repair
# and every later step meet recovery and removal at the clear pins. hem_top
# keeps it, because its rst_n is the chip reset into the synchronizer.
if {$::env(DESIGN_NAME) ne "hem_top"} {
    unset_path_exceptions -from [get_ports rst_n]
    puts "reset release: rst_n timed from here on"

    # Buffer any reset net that placement left unbuffered
    repair_design -verbose
}
