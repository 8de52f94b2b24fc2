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

# Read the cells, leaving out those the platform does not place
puts "synth: reading [llength $libs] liberty files"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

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

# Build against the constraints
read_sdc $sdc_file
set_thread_count 8
synthesize -effort medium

# Report timing and area
puts "synth: results"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
report_design_area
stat
report_checks -path_count 1 -digits 1
write_verilog $out_dir/$top.v
puts "synth: done"
