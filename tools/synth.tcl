# Synthesis for ASAP7 at the slow corner
# Arguments: top, file list, SDC, output folder, then any of
#   NAME=VALUE  a parameter, dropped where the top's source does not declare it
#   MODULE      a module kept as a black box, for the top level built unit by unit

set top [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc_file [lindex $argv 2]
set out_dir [lindex $argv 3]
set overrides {}
set boxes {}
foreach word [lrange $argv 4 end] {
    if {[string first = $word] >= 0} { lappend overrides $word } else { lappend boxes $word }
}
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

source [file join [file dirname [info script]] synth_libs.tcl]

# Read the cells, leaving out those the platform does not place
puts "synth: reading [llength $cell_libs] cell libraries and [llength $macro_libs] macro libraries"
read_liberty -dont_use $dont_use $cell_libs
read_liberty $macro_libs

# Read the RTL named by the file list
set sources {}
set include_dirs {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
    if {[string match "+incdir+*" $line]} {
        lappend include_dirs [string range $line 8 end]
    } else {
        lappend sources $line
    }
}
close $list_handle

# Keep only the parameters that the top declares
set top_source ""
foreach source $sources {
    if {[file rootname [file tail $source]] eq $top} { set top_source $source }
}
if {$top_source eq ""} { error "synth: no source file is named after $top" }
set source_handle [open $top_source r]
set top_text [read $source_handle]
close $source_handle
set parameters {}
foreach item $overrides {
    set name [lindex [split $item =] 0]
    if {[regexp "parameter\\s+(integer\\s+)?$name\\M" $top_text]} { lappend parameters $item }
}

set read_args [list -top $top]
foreach dir $include_dirs { lappend read_args -include $dir }
foreach item $parameters { lappend read_args -parameter $item }
foreach module $boxes { lappend read_args -blackbox $module }
puts "synth: reading [llength $sources] sources, top $top $parameters, [llength $boxes] units as black boxes"
read_rtl {*}$read_args {*}$sources

# Build any array past the wrappers' limit from registers, so the run still finishes and
# report_memories names it
set_memory_limit 65536

# Keep every register in its own polarity and write the stages that guide the equivalence check
if {[info exists ::env(SYNTH_STAGES)]} { set_design_rules -same_polarity }

# Build against the constraints
read_sdc $sdc_file
set_thread_count $threads
puts "synth: synthesizing"
set synth_args {-effort medium}
if {[info exists ::env(SYNTH_STAGES)]} { lappend synth_args -stages $::env(SYNTH_STAGES) }
synthesize {*}$synth_args

# Report against the clock itself, without the margin synthesis was built with
set_clock_uncertainty -setup 0 [get_clocks clk]

puts "synth: results"
report_results
report_worst_slack -max -digits 1
report_tns -digits 1
report_design_area
report_memories
stat
report_estimate -path_count 2

puts "synth: critical paths"
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_count 1 -digits 1
write_verilog $out_dir/$top.v
puts "synth: done"
