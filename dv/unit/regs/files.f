rtl/ufd_graph_pkg.sv
rtl/ufd_pkg.sv
rtl/ufd_regs.sv
rtl/sva/ufd_regs_checker.sv
dv/unit/regs/tb.sv
