# Bounded at 40 steps, with the clocks and synchronizers of the crossing FIFO proof. Each step
# holds a rising edge of either clock or of both, and the first synchronizer stage may keep the
# old value of a bit that changed just before the edge (../../rtl/ufd_sync.sv in place of the
# stand-in gives the plain capture). The harness keeps the clocks within a ratio of two. Every
# flop of the FIFO and both reset registers of the top level start from any value, and the
# reset pins are released at any step once each clock has sampled its own.
# The flush must end within 28 cycles of the slower clock after the later side's first edge out
# of reset. At this depth that check is made where both clocks run at about one rate, from
# step 31 on. With this capture a bound of 26 fails at step 35; with the plain capture a bound
# of 23 holds. A whole power-up flush on both sides is covered by step 17.
[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang --top ufd_rdo_cdc_fifo_power_up_harness ufd_sync_metastable.sv ufd_rdo_cdc_flush.sv ufd_rdo_cdc_fifo.sv ufd_rdo_cdc_fifo_power_up_harness.sv
hierarchy -top ufd_rdo_cdc_fifo_power_up_harness
proc
# The stand-in's step flops become solver-step flops before its free bits are made $anyseq,
# which read_slang cannot mark itself
formalff -clk2ff a:gclk %co:+[CLK] a:gclk %d
setattr -unset gclk -unset replaced_by_gclk a:gclk
setundef -undriven -anyseq
prep -top ufd_rdo_cdc_fifo_power_up_harness
memory_map
opt -fast
dffunmap
techmap -map ufd_clock_edge_map.v t:$dff
opt_clean

[files]
../common/ufd_sync_metastable.sv
../../rtl/ufd_rdo_cdc_flush.sv
../../rtl/ufd_rdo_cdc_fifo.sv
ufd_rdo_cdc_fifo_power_up_harness.sv
../common/ufd_clock_edge_map.v
