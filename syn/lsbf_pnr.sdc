# Landshut-BF unit constraints for layout

set clk_period 2500
set in_max 250
set in_min 0
set out_max 250
set out_min -50

# The reset reaches a unit through the top level's own buffers, after the
# block's input delay of 600 ps
set rst_max 900

create_clock -name clk -period $clk_period [get_ports clk]

# Time every port but the clock against the registers of the neighbouring units
set unit_inputs {}
foreach port [all_inputs] {
    if {[get_name $port] ni {clk rst_n}} { lappend unit_inputs $port }
}
set_input_delay -clock clk -max $in_max $unit_inputs
set_input_delay -clock clk -min $in_min $unit_inputs
set_input_delay -clock clk -max $rst_max [get_ports rst_n]
set_input_delay -clock clk -min $in_min [get_ports rst_n]

# Each output holds 50 ps past the edge and each input may change from the
# edge on, which leaves 50 ps of skew between the clock pins of two units
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
