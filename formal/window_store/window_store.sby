# Unbounded: both RAMs are replaced by an abstract model that returns arbitrary rows except at
# one tracked slot, chosen freely, whose rows are held by the harness.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ufd_window_store_harness ufd_pkg.sv ufd_graph_pkg.sv ufd_round_if.sv ufd_layer_if.sv ufd_store_ctl_if.sv ufd_sram_sp_abstract.sv ufd_window_store.sv ufd_window_store_harness.sv
hierarchy -top ufd_window_store_harness
proc
# read_slang drops the anyseq attribute, so free values are left undriven and made $anyseq
# here, before opt can fold the abstract RAM's read register away
setundef -undriven -anyseq
prep -top ufd_window_store_harness

[files]
../../rtl/ufd_pkg.sv
../../rtl/ufd_graph_pkg.sv
../../rtl/ufd_round_if.sv
../../rtl/ufd_layer_if.sv
../../rtl/ufd_store_ctl_if.sv
../common/ufd_sram_sp_abstract.sv
../../rtl/ufd_window_store.sv
ufd_window_store_harness.sv
