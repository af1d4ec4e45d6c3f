// The readout block's lists written out without the files that the decoder's lists already hold
// (graph package, SRAM wrapper, handshake and SRAM checkers)
-f rtl/ufd.f
-f rtl/ufd_sva.f
rtl/ufd_rdo_pkg.sv
rtl/ufd_rdo_entry_if.sv
rtl/ufd_rdo_state_if.sv
rtl/ufd_rdo_admit_if.sv
rtl/ufd_rdo_pair_if.sv
rtl/ufd_rdo_table_if.sv
rtl/ufd_rdo_shot_if.sv
rtl/ufd_rdo_event_if.sv
rtl/ufd_sync.sv
rtl/ufd_rdo_rx.sv
rtl/ufd_rdo_cdc_flush.sv
rtl/ufd_rdo_cdc_fifo.sv
rtl/ufd_rdo_disc_lane.sv
rtl/ufd_rdo_disc.sv
rtl/ufd_rdo_feedback.sv
rtl/ufd_rdo_round.sv
rtl/ufd_rdo_logical.sv
rtl/ufd_rdo_shot_log.sv
rtl/ufd_rdo_regs.sv
rtl/ufd_rdo_top.sv
rtl/sva/ufd_rdo_rx_checker.sv
rtl/sva/ufd_rdo_cdc_fifo_checker.sv
rtl/sva/ufd_rdo_disc_checker.sv
rtl/sva/ufd_rdo_feedback_checker.sv
rtl/sva/ufd_rdo_round_checker.sv
rtl/sva/ufd_rdo_logical_checker.sv
rtl/sva/ufd_rdo_regs_checker.sv
rtl/sva/ufd_rdo_top_checker.sv
dv/system/sys_tb_if.sv
dv/system/sys_tb_pkg.sv
dv/system/sys_stimulus.sv
dv/system/sys_scoreboard.sv
dv/system/sys_drivers.sv
dv/system/sys_env.sv
dv/system/sys_tests.sv
dv/system/tb.sv
