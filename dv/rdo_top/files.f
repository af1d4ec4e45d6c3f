-f rtl/ufd_rdo.f
-f rtl/ufd_rdo_sva.f
dv/rdo_top/rdo_tb_if.sv
dv/rdo_top/rdo_tb_pkg.sv
dv/rdo_top/rdo_tb_scoreboard.sv
dv/rdo_top/rdo_tb_source.sv
dv/rdo_top/rdo_tb_decoder.sv
dv/rdo_top/rdo_tb_apb.sv
dv/rdo_top/rdo_tb_env.sv
dv/rdo_top/rdo_tests_traffic.sv
dv/rdo_top/rdo_tests_errors.sv
dv/rdo_top/rdo_tests_regs.sv
dv/rdo_top/rdo_tests_reset.sv
dv/rdo_top/rdo_tests_power_up.sv
dv/rdo_top/rdo_tests_memory_reset.sv
dv/rdo_top/rdo_tests_reset_transfers.sv
dv/rdo_top/rdo_tests_mutants.sv
dv/rdo_top/rdo_tests_flush.sv
dv/rdo_top/tb.sv
