# Landshut-BF constraints for a unit synthesized on its own

set clk_period 2500
set port_delay 250

create_clock -name clk -period $clk_period [get_ports clk]

# Synthesis builds every path to its own layout estimate and trades the rest
# for area, so products and wide sums come out just fast enough. A setup margin
# of 300 ps keeps room for clock skew and for the buffering that placement adds.
set_clock_uncertainty -setup 300 [get_clocks clk]

# Unit ports are driven and loaded by registers of neighbouring units
set unit_inputs {}
foreach port [all_inputs] {
    if {[lsearch -exact {clk rst_n} [get_full_name $port]] < 0} { lappend unit_inputs $port }
}
set_input_delay -clock clk -max $port_delay $unit_inputs
set_input_delay -clock clk -min 0 $unit_inputs
set_output_delay -clock clk -max $port_delay [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# The reset net has no buffer tree until placement
set_false_path -from [get_ports rst_n]
