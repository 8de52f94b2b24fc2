# Landshut-BF timing constraints

set clk_period 2500
set in_max 600
set in_min 50
set out_max 600
set out_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [get_ports {frame_sync s_elem_* s_tx_tvalid s_tx_tdata s_nav_tvalid s_nav_tdata s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb s_axil_wvalid s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready}]

set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_input_delay -clock clk -max $in_max [get_ports rst_n]
set_input_delay -clock clk -min $in_min [get_ports rst_n]
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
