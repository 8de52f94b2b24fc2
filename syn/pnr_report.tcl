# Landshut-BF sign-off report of one routed unit
# Environment: PNR_TOP, PNR_RESULTS (the flow's results folder), PNR_OUT, PNR_MACROS, FLOW_HOME

set top $::env(PNR_TOP)
set results $::env(PNR_RESULTS)
set out $::env(PNR_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read both corners
define_corners WC BC
set cell_libs {
    asap7sc7p5t_AO_RVT_CORNER_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_CORNER_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_CORNER_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_CORNER_nldm_211120.lib.gz
    asap7sc7p5t_SEQ_RVT_CORNER_nldm_220123.lib
}
foreach {corner tag} {WC SS BC FF} {
    foreach lib $cell_libs {
        read_liberty -corner $corner $lib_dir/[string map [list CORNER $tag] $lib]
    }
    foreach macro $::env(PNR_MACROS) {
        read_liberty -corner $corner $lib_dir/$macro.lib
    }
}

# Read the routed design and extract its wires
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
source $platform/setRC.tcl
extract_parasitics -ext_model_file $platform/rcx_patterns.rules
write_spef $out/$top.spef
read_spef $out/$top.spef
puts "pnr: design $top"

# Count cells and area
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]]} { continue }
    incr cells
    if {[$master isBlock]} { incr macros }
}
puts "pnr: cells $cells macros $macros"

# Find signal nets that have pins to join but no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} { continue }
    incr nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
        if {$unrouted <= 20} { puts "pnr: unrouted net [$net getName]" }
    }
}
puts "pnr: routed nets [expr {$nets - $unrouted}] of $nets, unrouted $unrouted"

# Check the routed metal against the design rules
set drc_file $out/drc.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
set violations 0
if {[file exists $drc_file]} {
    set handle [open $drc_file r]
    foreach line [split [read $handle] "\n"] {
        if {[string match -nocase "*violation type*" $line]} { incr violations }
    }
    close $handle
}
puts "pnr: drc violations $violations"

# Report setup and hold at each corner
foreach corner {WC BC} {
    foreach {check flag} {setup -max hold -min} {
        set worst [sta::worst_slack $flag -corner $corner]
        set total [sta::total_negative_slack $flag -corner $corner]
        puts [format "pnr: %s %s worst_slack %.1f total_negative_slack %.1f" $corner $check $worst $total]
    }
}
puts "pnr: setup path"
report_checks -path_delay max -digits 1
puts "pnr: hold path"
report_checks -path_delay min -digits 1
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $out/$top.v
puts "pnr: done"
