# 64 MHz core clock and 125 MHz front-end clock, asynchronous to each other
set clk_period 15.625
set fe_period 8.0
set clk_port [get_ports clk]
set fe_port [get_ports fe_clk]
create_clock -name clk -period $clk_period $clk_port
create_clock -name fe_clk -period $fe_period $fe_port

# Jitter and margin as for the decoder
set_clock_uncertainty -setup 0.25 [get_clocks {clk fe_clk}]
set_clock_uncertainty -hold 0.10 [get_clocks {clk fe_clk}]

# Clock-tree estimate while the clocks are ideal
set_clock_latency 1.0 [get_clocks {clk fe_clk}]

# Ports are timed against virtual copies of their clocks with the insertion delay of a
# neighbouring block's tree as source latency, as in the decoder's constraints
create_clock -name clk_io -period $clk_period
create_clock -name fe_clk_io -period $fe_period
set_clock_latency -source -min 0.35 [get_clocks {clk_io fe_clk_io}]
set_clock_latency -source -max 1.20 [get_clocks {clk_io fe_clk_io}]
set_clock_uncertainty -setup 0.25 [get_clocks {clk_io fe_clk_io}]
set_clock_uncertainty -hold 0.10 [get_clocks {clk_io fe_clk_io}]

# The two domains are asynchronous. Only the crossing FIFO's Gray pointers, its flush request
# and acknowledge, and the read of its storage cross, each into a synchronizer or (the storage)
# into logic that uses it two or more core cycles after it was written. We bound every crossing
# path by the shorter period, so the bits of a Gray pointer land within one front-end cycle of
# each other and an entry has settled before its pointer is seen.
set_clock_groups -asynchronous -allow_paths -group {clk clk_io} -group {fe_clk fe_clk_io}
set_max_delay $fe_period -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks clk]
set_max_delay $fe_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fe_clk]

set fe_inputs [get_ports {fe_rst_n result_axis_*}]
set fe_outputs [get_ports result_axis_tready]
set core_inputs [delete_from_list [delete_from_list [all_inputs] [concat $clk_port $fe_port]] $fe_inputs]
set core_outputs [delete_from_list [all_outputs] $fe_outputs]

# Inputs come from flops of the neighbouring blocks
# Max: clock-to-output of that flop at the slow corner and logic and wire, a quarter of the cycle
# at 125 MHz and 3.5 ns as in the decoder at 64 MHz
# Min: clock-to-output of a lightly loaded sg13g2_dfrbp_1 at the fast corner, and no wire
set_input_delay -max 4.0 -clock clk_io $core_inputs
set_input_delay -min 0.15 -clock clk_io $core_inputs
set_input_delay -max 2.0 -clock fe_clk_io $fe_inputs
set_input_delay -min 0.15 -clock fe_clk_io $fe_inputs

# Outputs go to flops of the neighbouring blocks
set_output_delay -max 4.0 -clock clk_io $core_outputs
set_output_delay -min 0.1 -clock clk_io $core_outputs
set_output_delay -max 2.0 -clock fe_clk_io $fe_outputs
set_output_delay -min 0.1 -clock fe_clk_io $fe_outputs

# Port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $core_inputs $fe_inputs]
set_load 0.02 [all_outputs]

# Transition limit for the repair, as in the decoder's constraints
set_max_transition 1.0 [current_design]
