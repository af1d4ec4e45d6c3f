# Bounded at 54 steps of the free clocks, which the harness keeps within a ratio of two, from
# any state of the FIFO with both resets low for five edges of each clock. A whole power-up
# flush on both sides is covered by step 23. Depth 60 also passed, in 104 s against about
# 40 s here.
[options]
mode bmc
depth 54
multiclock on

[engines]
abc bmc3

[script]
read_slang --top ufd_rdo_cdc_fifo_power_up_harness ufd_sync.sv ufd_rdo_cdc_fifo.sv ufd_rdo_cdc_fifo_power_up_harness.sv
hierarchy -top ufd_rdo_cdc_fifo_power_up_harness
proc
prep -top ufd_rdo_cdc_fifo_power_up_harness
memory_map
opt -fast

[files]
../../rtl/ufd_sync.sv
../../rtl/ufd_rdo_cdc_fifo.sv
ufd_rdo_cdc_fifo_power_up_harness.sv
