# 64 MHz core clock
set clk_period 15.625
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Jitter and margin for setup. Hold needs no jitter, since both edges come from the same clock
# edge, so it keeps only a margin.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Clock-tree estimate for synthesis and placement. It only applies while the clock is ideal, so
# the built tree replaces it after clock-tree synthesis.
set_clock_latency 1.0 [get_clocks clk]

# Ports are timed against clk_io, a virtual copy of clk. The blocks on either side of us hang
# off the same clock tree, so their flops see about the insertion delay that ours do. We give
# clk_io that delay as source latency, which is kept when the flow propagates the clocks, so a
# port launches or captures where a neighbouring flop would and not at the clock pin.
# One constraint file serves both corners, so the latency is a bound and not one figure: -min is
# below the earliest sink of our own tree at the fast corner and -max above the latest at the
# slow corner, in extracted layouts of this block (earliest 0.399 ns, latest 1.180 ns), which
# leaves 0.05 ns and 0.02 ns of room for the tree of the next layout. Every port path runs
# between clk_io and one of our own flops, and its check takes the neighbour's flop at the end
# of the range that is worse for it, at both corners: an input's hold check launches at 0.35 ns,
# an output's hold check captures at 1.20 ns, and the setup checks the other way round.
create_clock -name clk_io -period $clk_period
set_clock_latency -source -min 0.35 [get_clocks clk_io]
set_clock_latency -source -max 1.20 [get_clocks clk_io]
set_clock_uncertainty -setup 0.25 [get_clocks clk_io]
set_clock_uncertainty -hold 0.10 [get_clocks clk_io]

set data_inputs [delete_from_list [all_inputs] $clk_port]

# Inputs, including rst_n, come from flops of the neighbouring blocks
# Max: clock-to-output of that flop at the slow corner (0.5 ns) and 3.5 ns of logic and wire
# Min: clock-to-output of a lightly loaded sg13g2_dfrbp_1 at the fast corner, and no wire
set_input_delay -max 4.0 -clock clk_io $data_inputs
set_input_delay -min 0.15 -clock clk_io $data_inputs

# Outputs go to flops of the neighbouring blocks
# Max: their setup time and 3.5 ns of logic and wire before it
# Min: one buffer and some wire to the receiving flop (0.2 ns at the fast corner) less its hold
# time, which is at most 0.1 ns
set_output_delay -max 4.0 -clock clk_io [all_outputs]
set_output_delay -min 0.1 -clock clk_io [all_outputs]

# Port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# Transition limit for the repair. The standard-cell libraries set max_transition at the last
# point of their delay tables (2.507 ns), so without this the repair accepts a 1.6 ns net. We cap
# every pin at 1.0 ns, the default of the SRAM libraries, which keeps cell delays out of the
# widest step of the tables (1.263 ns to 2.507 ns) and leaves slow edges less open to crosstalk.
set_max_transition 1.0 [current_design]
