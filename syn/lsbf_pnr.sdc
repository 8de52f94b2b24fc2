# Landshut-BF unit constraints for layout

set clk_period 2500
set in_max 250
set in_min 50
set out_max 250
set out_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# Time every port but the clock against the registers of the neighbouring units
set unit_inputs {}
foreach port [all_inputs] {
    if {[get_name $port] ne "clk"} { lappend unit_inputs $port }
}
set_input_delay -clock clk -max $in_max $unit_inputs
set_input_delay -clock clk -min $in_min $unit_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
