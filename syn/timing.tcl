# Slow-corner timing of the synthesized netlist with ideal clocks and no wires
set libs [concat [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib] \
              $::env(UFD_SRAM_SLOW_LIBS)]
foreach lib $libs {
  read_liberty $lib
}
read_verilog $::env(UFD_NETLIST)
link_design $::env(UFD_TOP)
read_sdc $::env(UFD_SDC)

set data_inputs [all_inputs]
foreach clock_port $::env(UFD_CLOCK_PORTS) {
  set data_inputs [delete_from_list $data_inputs [get_ports $clock_port]]
}

report_checks -path_delay max -group_path_count 10 -digits 3
report_checks -path_delay min -group_path_count 3 -digits 3

# Port paths against clk_io
report_checks -path_delay min_max -from $data_inputs -to [all_registers] -digits 3
report_checks -path_delay min_max -from [all_registers] -to [all_outputs] -digits 3

# With two clocks a query can return one path per clock group, so we take the worst of them
proc worst_slack_of {path_ends} {
  set worst {}
  foreach path_end $path_ends {
    set slack [$path_end slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Worst setup slack by kind of path
set flops {}
foreach register [all_registers -cells] {
  if {![string match RM_IHPSG13_* [get_property $register ref_name]]} {
    lappend flops $register
  }
}
foreach {kind from to} [list "flop to flop" $flops $flops "input to register" $data_inputs [all_registers] \
                          "register to output" [all_registers] [all_outputs]] {
  set slack [worst_slack_of [find_timing_paths -from $from -to $to -path_delay max]]
  if {$slack ne {}} {
    puts [format "setup slack %s %.3f" $kind [expr {$slack * 1e9}]]
  }
}

# Paths from an input to an output through logic alone. Once an output is known to be reached,
# every input is tried against it, so that each pair of ports is counted once.
set port_paths 0
set reached [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
  -group_path_count 1000000 -endpoint_path_count 1]
foreach path_end $reached {
  set output [$path_end pin]
  foreach input $data_inputs {
    set slack [worst_slack_of [find_timing_paths -from $input -to $output -path_delay max]]
    if {$slack ne {}} {
      puts [format "port path from %s to %s slack %.3f" [get_full_name $input] [get_full_name $output] \
        [expr {$slack * 1e9}]]
      incr port_paths
    }
  }
}
puts "outputs reached from inputs [llength $reached]"
puts "port paths from inputs to outputs $port_paths"

report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3

# External delays per port
source [file join $::env(UFD_ROOT) syn port_delays.tcl]
set missing_ports 0
foreach entry [ports_without_delays $data_inputs [all_outputs]] {
  lassign $entry direction port absent
  puts "port $port has no $direction delay for [join $absent {, }]"
  incr missing_ports
}
puts "ports checked [llength $data_inputs] inputs [llength [all_outputs]] outputs"
puts "ports without min and max delay $missing_ports"

# Unconstrained endpoints
set unconstrained 0
foreach problem [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  foreach endpoint [lrange $problem 1 end] {
    puts "unconstrained endpoint $endpoint"
    incr unconstrained
  }
}
puts "unconstrained endpoints $unconstrained"
exit
