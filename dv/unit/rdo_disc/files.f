rtl/ufd_rdo_pkg.sv
rtl/ufd_rdo_entry_if.sv
rtl/ufd_rdo_state_if.sv
rtl/ufd_rdo_admit_if.sv
rtl/ufd_rdo_table_if.sv
rtl/ufd_rdo_event_if.sv
rtl/ufd_sram_sp.sv
rtl/ufd_rdo_disc_lane.sv
rtl/ufd_rdo_disc.sv
rtl/sva/ufd_sram_sp_checker.sv
rtl/sva/ufd_rdo_disc_checker.sv
dv/unit/rdo_disc/disc_ref_pkg.sv
dv/unit/rdo_disc/tb.sv
