rtl/ufd_graph_pkg.sv
rtl/ufd_pkg.sv
rtl/ufd_round_if.sv
rtl/ufd_layer_if.sv
rtl/ufd_store_ctl_if.sv
rtl/ufd_sram_sp.sv
rtl/ufd_ingest.sv
rtl/ufd_window_store.sv
rtl/sva/ufd_handshake_checker.sv
rtl/sva/ufd_sram_sp_checker.sv
rtl/sva/ufd_ingest_checker.sv
rtl/sva/ufd_window_store_checker.sv
dv/unit/ingest/ingest_ref_pkg.sv
dv/unit/ingest/tb.sv
