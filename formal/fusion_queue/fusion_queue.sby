# Unbounded by k-induction. The queue RAM is replaced by an abstract model that returns
# arbitrary data except at the addresses holding the two tracked entries, so every fill level
# and pointer wrap of the 256 entries is covered.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top ufd_fusion_queue_harness ufd_pkg.sv ufd_graph_pkg.sv ufd_ctrl_if.sv ufd_fusion_if.sv ufd_sram_sp_abstract.sv ufd_fusion_queue.sv ufd_fusion_queue_harness.sv
hierarchy -top ufd_fusion_queue_harness
proc
# read_slang drops the anyseq attribute, so free values are left undriven and made $anyseq
# here, before opt can fold the abstract RAM's read register away
setundef -undriven -anyseq
prep -top ufd_fusion_queue_harness

[files]
../../rtl/ufd_pkg.sv
../../rtl/ufd_graph_pkg.sv
../../rtl/ufd_ctrl_if.sv
../../rtl/ufd_fusion_if.sv
../common/ufd_sram_sp_abstract.sv
../../rtl/ufd_fusion_queue.sv
ufd_fusion_queue_harness.sv
