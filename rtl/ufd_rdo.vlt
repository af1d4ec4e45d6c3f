`verilator_config
// The readout block takes only the qubit supports and logical masks from the decoder's graph
// package, whose neighbour tables serve the decoder alone
lint_off -rule UNUSEDPARAM -file "*/ufd_graph_pkg.sv"
