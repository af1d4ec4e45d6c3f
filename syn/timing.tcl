# Slow-corner timing of the synthesized netlist with ideal clocks and no wires
set libs [concat [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib] \
              $::env(UFD_SRAM_SLOW_LIBS)]
foreach lib $libs {
  read_liberty $lib
}
read_verilog $::env(UFD_NETLIST)
link_design ufd_top
read_sdc $::env(UFD_ROOT)/syn/constraint.sdc

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

report_checks -path_delay max -group_path_count 10 -digits 3
report_checks -path_delay min -group_path_count 3 -digits 3

# Port paths against clk_io
report_checks -path_delay min_max -from $data_inputs -to [all_registers] -digits 3
report_checks -path_delay min_max -from [all_registers] -to [all_outputs] -digits 3

report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3

# External delays per port
# This STA has no query for the delays of a port, so we read them back from write_sdc. A port
# that lacks only its min delay drops out of the hold checks without any warning from
# check_setup, which is why each port is checked for both bounds on both edges.
proc note_delay {direction args} {
  global port_delay
  set bounds {}
  set edges {}
  foreach word [lrange $args 0 end-1] {
    switch -- $word {
      -min - -max { lappend bounds [string range $word 1 end] }
      -rise - -fall { lappend edges [string range $word 1 end] }
    }
  }
  if {$bounds eq {}} { set bounds {min max} }
  if {$edges eq {}} { set edges {rise fall} }
  foreach port [lindex $args end] {
    foreach bound $bounds {
      foreach edge $edges {
        set port_delay($direction,$port,$bound,$edge) 1
      }
    }
  }
}

proc port_names {args} {
  set names {}
  foreach word $args {
    if {![string match -* $word]} {
      lappend names {*}$word
    }
  }
  return $names
}

set handle [file tempfile written_sdc ufd_ports.sdc]
close $handle
write_sdc -no_timestamp $written_sdc
set reader [interp create -safe]
$reader eval {proc unknown {args} {}}
$reader alias set_input_delay note_delay input
$reader alias set_output_delay note_delay output
$reader alias get_ports port_names
$reader alias get_clocks port_names
$reader invokehidden source $written_sdc
interp delete $reader
file delete $written_sdc

set missing_ports 0
foreach {direction ports} [list input $data_inputs output [all_outputs]] {
  foreach object $ports {
    set port [get_full_name $object]
    set absent {}
    foreach bound {min max} {
      foreach edge {rise fall} {
        if {![info exists port_delay($direction,$port,$bound,$edge)]} {
          lappend absent "$bound $edge"
        }
      }
    }
    if {$absent ne {}} {
      puts "port $port has no $direction delay for [join $absent {, }]"
      incr missing_ports
    }
  }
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
