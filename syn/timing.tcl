# Slow-corner timing of the synthesized netlist with ideal clocks and no wires
set libs [concat [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib] \
              $::env(UFD_SRAM_SLOW_LIBS)]
foreach lib $libs {
  read_liberty $lib
}
read_verilog $::env(UFD_NETLIST)
link_design ufd_top
read_sdc $::env(UFD_ROOT)/syn/constraint.sdc

report_checks -path_delay max -group_path_count 10 -digits 3
report_checks -path_delay min -group_path_count 3 -digits 3
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3
exit
