# Block synthesis

set top ""
set filelist ""
set sdc ""
set out ""
set libs {}
set dont_use {}
set threads 1
set effort 2
set aim 1

# Read arguments
foreach {key value} $argv {
    switch -- $key {
        -top { set top $value }
        -filelist { set filelist $value }
        -sdc { set sdc $value }
        -out { set out $value }
        -lib { lappend libs $value }
        -dont_use { lappend dont_use $value }
        -threads { set threads $value }
        -effort { set effort $value }
        -aim { set aim $value }
        default { error "synth.tcl: unknown argument $key, expected -top -filelist -sdc -out -lib -dont_use -threads -effort -aim" }
    }
}
foreach {name value} [list top $top filelist $filelist sdc $sdc out $out] {
    if {$value eq ""} { error "synth.tcl: -$name is required" }
}
if {[llength $libs] == 0} { error "synth.tcl: no -lib given" }

# Expand a file list into include folders and sources
proc read_filelist {path includes_var sources_var} {
    upvar $includes_var includes
    upvar $sources_var sources
    if {![file isfile $path]} { error "synth.tcl: file list $path is missing" }
    set handle [open $path r]
    set text [read $handle]
    close $handle
    set words {}
    foreach line [split $text "\n"] {
        regsub {//.*$} $line "" line
        foreach word [regexp -all -inline {\S+} $line] { lappend words $word }
    }
    for {set index 0} {$index < [llength $words]} {incr index} {
        set word [lindex $words $index]
        if {$word eq "-f" || $word eq "-F"} {
            incr index
            read_filelist [lindex $words $index] includes sources
        } elseif {[string match "+incdir+*" $word]} {
            foreach folder [split [string range $word 8 end] "+"] {
                if {$folder ne ""} { lappend includes $folder }
            }
        } elseif {[file isfile $word]} {
            lappend sources $word
        } else {
            error "synth.tcl: $word in $path is missing"
        }
    }
}

set includes {}
set sources {}
read_filelist $filelist includes sources
file mkdir $out

# Read cell libraries ahead of macro libraries, because the first file sets the time unit
foreach lib $libs { read_liberty $lib }
set read_options [list -top $top]
foreach folder $includes { lappend read_options -include $folder }
read_rtl {*}$read_options -ignore_assertions {*}$sources
if {[llength $dont_use] > 0} { set_dont_use $dont_use }
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# Aim the build at a share of the SDC period. gatesyn spends any time its own
# layout estimate leaves over on area, and that estimate is kinder than the
# ideal-clock timing of the reports and of layout, so a build at the full
# period lands with negative slack before repair. The SDC and every report
# still time against the full period.
set_layout_estimate -figures [list aim $aim]

# Build and report
synthesize -effort $effort -stages $out/stages
write_netlist $out/$top.v
puts "== results"
report_results
puts "== cells"
report_cell_usage
puts "== memories"
report_memories
puts "== setup"
report_worst_slack -max
report_tns -max
report_checks -path_count 5000 -format end
report_checks -path_count 5
