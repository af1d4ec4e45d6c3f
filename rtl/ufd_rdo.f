rtl/ufd_graph_pkg.sv
rtl/ufd_rdo_pkg.sv
rtl/ufd_rdo_entry_if.sv
rtl/ufd_rdo_state_if.sv
rtl/ufd_rdo_admit_if.sv
rtl/ufd_rdo_pair_if.sv
rtl/ufd_rdo_table_if.sv
rtl/ufd_rdo_shot_if.sv
rtl/ufd_rdo_event_if.sv
rtl/ufd_sram_sp.sv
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
