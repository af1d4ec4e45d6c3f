# Unbounded by k-induction, with every status input and event free and an APB requester
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top ufd_regs_harness ufd_graph_pkg.sv ufd_pkg.sv ufd_regs.sv ufd_regs_harness.sv
hierarchy -top ufd_regs_harness
proc
prep -top ufd_regs_harness

[files]
../../rtl/ufd_graph_pkg.sv
../../rtl/ufd_pkg.sv
../../rtl/ufd_regs.sv
ufd_regs_harness.sv
