rtl/sva/ufd_handshake_checker.sv
rtl/sva/ufd_sram_sp_checker.sv
rtl/sva/ufd_rdo_rx_checker.sv
rtl/sva/ufd_rdo_cdc_fifo_checker.sv
rtl/sva/ufd_rdo_disc_checker.sv
rtl/sva/ufd_rdo_feedback_checker.sv
rtl/sva/ufd_rdo_round_checker.sv
rtl/sva/ufd_rdo_logical_checker.sv
rtl/sva/ufd_rdo_regs_checker.sv
rtl/sva/ufd_rdo_top_checker.sv
