# Bounded at 26 steps. Each step holds a rising edge of either clock or of both, in any order
# and ratio, because the script below makes every flop a flop of the solver step that its clock
# enables. A step with no edge changes nothing and is left out. The first synchronizer stage
# may keep the old value of a bit that changed just before the edge (../../rtl/ufd_sync.sv in
# place of the stand-in gives the plain capture). Resets of either side come at any time, and
# one side at most is reset again while the flush of its own previous reset is under way. The
# covers are reached by step 24: both tagged entries read (step 6), a complete flush (step 19),
# and a tagged entry dropped by a flush with the next one read after it (step 24). The FIFO is
# two entries deep here, because four entries take about five times as long at this depth.
# rdo_cdc_fifo_both_again.sby drops the limit on repeated resets and fails (see README, Known
# issues); make formal does not run it.
[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang --top ufd_rdo_cdc_fifo_harness ufd_sync_metastable.sv ufd_rdo_cdc_flush.sv ufd_rdo_cdc_fifo.sv ufd_rdo_cdc_fifo_formal_checker.sv ufd_rdo_cdc_fifo_harness.sv
hierarchy -top ufd_rdo_cdc_fifo_harness
proc
# The stand-in's step flops become solver-step flops before its free bits are made $anyseq,
# which read_slang cannot mark itself
formalff -clk2ff a:gclk %co:+[CLK] a:gclk %d
setattr -unset gclk -unset replaced_by_gclk a:gclk
setundef -undriven -anyseq
prep -top ufd_rdo_cdc_fifo_harness
memory_map
opt -fast
dffunmap
techmap -map ufd_clock_edge_map.v t:$dff
opt_clean

[files]
../common/ufd_sync_metastable.sv
../../rtl/ufd_rdo_cdc_flush.sv
../../rtl/ufd_rdo_cdc_fifo.sv
ufd_rdo_cdc_fifo_formal_checker.sv
ufd_rdo_cdc_fifo_harness.sv
../common/ufd_clock_edge_map.v
