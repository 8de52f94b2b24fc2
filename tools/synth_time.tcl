# Timing of the top level stitched from its unit netlists
# Arguments: top, SDC, output folder, top-level netlist, unit netlists

set top [lindex $argv 0]
set sdc_file [lindex $argv 1]
set out_dir [lindex $argv 2]
set top_netlist [lindex $argv 3]
set unit_netlists [lrange $argv 4 end]
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

source [file join [file dirname [info script]] synth_libs.tcl]

# Name the unit modules by their netlists
set unit_modules {}
foreach netlist $unit_netlists { lappend unit_modules [file rootname [file tail $netlist]] }

# Find the unit instances and drop the parameters that their black boxes were written with
set handle [open $top_netlist r]
set text [read $handle]
close $handle
set units {}
set lines {}
foreach line [split $text "\n"] {
    if {[regexp {^(\s*)(lsbf_\w+)\s+#\(.*\)\s+(\S+)\s+\($} $line -> indent module instance]} {
        set line "$indent$module $instance ("
    }
    if {[regexp {^\s*(lsbf_\w+)\s+(\S+)\s+\($} $line -> module instance]
        && [lsearch -exact $unit_modules $module] >= 0} {
        lappend units $instance $module
    }
    lappend lines $line
}
set stitched $out_dir/${top}_stitched.v
set handle [open $stitched w]
puts -nonewline $handle [join $lines "\n"]
close $handle
if {[llength $units] / 2 != [llength $unit_modules]} {
    error "synth: the top-level netlist instantiates [expr {[llength $units] / 2}] of [llength $unit_modules] units"
}

# Read and link the netlists as written
puts "synth: reading [llength $cell_libs] cell libraries and [llength $macro_libs] macro libraries"
read_liberty -dont_use $dont_use $cell_libs
read_liberty $macro_libs
set_thread_count $threads
puts "synth: linking $top from [expr {[llength $unit_netlists] + 1}] netlists"
read_verilog $stitched {*}$unit_netlists
set_flatten_separator /
link_design -as_written $top
read_sdc $sdc_file

# Report the whole design against the clock itself, without the margin synthesis was built with
set_clock_uncertainty -setup 0 [get_clocks clk]
puts "synth: results"
report_results
report_worst_slack -max -digits 1
report_tns -digits 1
report_design_area

# Name the units; the summary sorts the endpoints by them
foreach {instance module} $units {
    puts "synth: unit $instance module $module"
}

# Report every timed endpoint and the worst paths of the design
puts "synth: endpoints"
report_checks -path_delay max -group_path_count 10000000 -format end -digits 1
puts "synth: critical paths"
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_count 1 -digits 1

# Time the rest apart from the reset port as well, so that a path from the reset cannot hide the
# worst of the others
puts "synth: paths not from rst_n"
set_false_path -from [get_ports rst_n]
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_count 1 -digits 1
puts "synth: done"
