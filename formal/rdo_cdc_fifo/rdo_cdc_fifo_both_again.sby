# The proof of rdo_cdc_fifo.sby with both sides free to be reset again while the flushes of
# their own previous resets are under way. It fails at step 21, and make formal does not run it
# (README, Known issues).
[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -D UFD_BOTH_SIDES_AGAIN --top ufd_rdo_cdc_fifo_harness ufd_sync_metastable.sv ufd_rdo_cdc_flush.sv ufd_rdo_cdc_fifo.sv ufd_rdo_cdc_fifo_formal_checker.sv ufd_rdo_cdc_fifo_harness.sv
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
