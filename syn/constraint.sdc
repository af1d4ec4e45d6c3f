# 64 MHz core clock, port delays as a share of the period
set clk_period 15.625
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 0.25 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max 4.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 4.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
