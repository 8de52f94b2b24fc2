# Synthesis for ASAP7 at the slow corner
# Arguments: top, file list, SDC, output folder, optional parameter overrides NAME=VALUE

set top [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc_file [lindex $argv 2]
set out_dir [lindex $argv 3]
set overrides [lrange $argv 4 end]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]

# RAM macros of the wrappers, read after the cells because the first library sets the time unit
set macros {
    fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram_256x128 fakeram7_2048x39
    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
}
set macro_libs {}
foreach macro $macros { lappend macro_libs $lib_dir/$macro.lib }

# Top-level instances reported one by one, as instance and module
set units {
    u_ingest lsbf_ingest
    u_coef_bank lsbf_coef_bank
    u_combiner lsbf_combiner
    u_rotator lsbf_rotator
    u_beam_out lsbf_beam_out
    u_spreader lsbf_spreader
    u_train_manual lsbf_train_manual
    u_correlator lsbf_correlator
    u_solver lsbf_solver
    u_coef_gen lsbf_coef_gen
    u_geometry lsbf_geometry
    u_handover lsbf_handover
    u_tracker lsbf_tracker
    u_sequencer lsbf_sequencer
    u_beam_state lsbf_beam_state
    u_timebase lsbf_timebase
    u_axil lsbf_axil_slave
    u_regs lsbf_regs
    u_regs_adapt lsbf_regs_adapt
    u_regs_nav lsbf_regs_nav
    u_regs_ho lsbf_regs_ho
}

# Read the cells, leaving out those the platform does not place
puts "synth: reading [llength $libs] cell libraries and [llength $macro_libs] macro libraries"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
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
set read_args [list -top $top]
foreach dir $include_dirs { lappend read_args -include $dir }
foreach item $overrides { lappend read_args -parameter $item }
puts "synth: reading [llength $sources] sources, top $top $overrides"
read_rtl {*}$read_args {*}$sources

# Build any array past the wrappers' limit from registers, so the run still finishes and
# report_memories names it
set_memory_limit 65536

# Keep the top-level units apart so that each is counted, or take a single unit whole
if {$top ne "lsbf_top"} { set units {} }
set unit_modules {}
foreach {instance module} $units { lappend unit_modules $module }
if {[llength $unit_modules] > 0} { set_keep_hierarchy $unit_modules }

# Build against the constraints
read_sdc $sdc_file
set_thread_count 4
puts "synth: synthesizing"
synthesize -effort medium

# Report against the clock itself, without the margin synthesis was built with
set_clock_uncertainty -setup 0 [get_clocks clk]

# Report the whole design
puts "synth: results"
report_results
report_worst_slack -max -digits 1
puts "synth: hold slack"
report_worst_slack -min -digits 1
report_tns -digits 1
report_design_area
report_memories
stat
report_estimate -path_count 2

# Sort the timing endpoints by unit
set endpoints {}
foreach pin [all_registers -data_pins] { lappend endpoints $pin }
foreach cell [get_cells -hierarchical -filter "is_macro == true"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] { lappend endpoints $pin }
}
foreach {instance module} $units { set unit_pins($instance) {} }
set other_pins {}
foreach pin $endpoints {
    set name [get_full_name $pin]
    set instance [lindex [split $name "/."] 0]
    if {[info exists unit_pins($instance)]} {
        lappend unit_pins($instance) $pin
    } else {
        lappend other_pins $pin
    }
}
set unit_pins(top) $other_pins

# Report setup slack per unit, by endpoint
dict set units top $top
foreach {instance module} $units {
    set pins $unit_pins($instance)
    set worst none
    set total 0.0
    foreach pin $pins {
        set slack [get_property $pin slack_max]
        if {$slack > 1e29} { continue }
        if {$worst eq "none" || $slack < $worst} { set worst $slack }
        if {$slack < 0} { set total [expr {$total + $slack}] }
    }
    puts [format "synth: unit %s module %s endpoints %d setup_wns %s setup_tns %.1f" \
        $instance $module [llength $pins] $worst $total]
    if {[llength $pins] > 0} {
        puts "synth: unit $instance setup path"
        report_checks -path_delay max -to $pins -digits 1
    }
}

# Report the worst paths of the design
puts "synth: critical paths"
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay min -group_path_count 5 -format end -digits 1
report_checks -path_count 1 -digits 1
write_verilog $out_dir/$top.v
puts "synth: done"
