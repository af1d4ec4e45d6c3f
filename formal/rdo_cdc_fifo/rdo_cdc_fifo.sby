# Bounded at 20 steps of the free clocks, so at most 10 rising edges of each clock. The clocks
# toggle freely, which covers every ratio and phase, and the storage starts with arbitrary
# contents. The harness covers are reached by step 17: a complete flush, and a tagged entry
# dropped by a flush with the next tagged entry read after it. Depth 24 also passed, in 65 s
# against 26 s here.
# k-induction lacks invariants for the synchronizer stages, and PDR does not finish within
# the time limit.
[options]
mode bmc
depth 20
multiclock on

[engines]
abc bmc3

[script]
read_slang --top ufd_rdo_cdc_fifo_harness ufd_sync.sv ufd_rdo_cdc_fifo.sv ufd_rdo_cdc_fifo_formal_checker.sv ufd_rdo_cdc_fifo_harness.sv
hierarchy -top ufd_rdo_cdc_fifo_harness
proc
prep -top ufd_rdo_cdc_fifo_harness
memory_map
opt -fast

[files]
../../rtl/ufd_sync.sv
../../rtl/ufd_rdo_cdc_fifo.sv
ufd_rdo_cdc_fifo_formal_checker.sv
ufd_rdo_cdc_fifo_harness.sv
