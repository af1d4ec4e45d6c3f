-f rtl/ufd.f
-f rtl/ufd_sva.f
dv/top/ufd_tb_pkg.sv
dv/top/ufd_tb_case_pkg.sv
dv/top/ufd_tb_stream_source.sv
dv/top/ufd_tb_stream_sink.sv
dv/top/ufd_tb_apb_master.sv
dv/top/ufd_tb_window_monitor.sv
dv/top/tb.sv
