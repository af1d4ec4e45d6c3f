rtl/ufd_rdo_pkg.sv
rtl/ufd_sync.sv
rtl/ufd_rdo_cdc_flush.sv
rtl/ufd_rdo_cdc_fifo.sv
rtl/sva/ufd_rdo_cdc_fifo_checker.sv
dv/unit/rdo_cdc_fifo/tb.sv
