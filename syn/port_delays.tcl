# Ports without a minimum and a maximum external delay on both edges, for timing.tcl and
# layout_report.tcl. The STA has no query for the delays of a port, so we write the constraints
# out and replay their delay commands in a safe interpreter. A port that lacks only its min delay
# drops out of the hold checks without any warning from check_setup.
proc note_port_delay {direction args} {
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

proc sdc_object_names {args} {
  set names {}
  foreach word $args {
    if {![string match -* $word]} {
      lappend names {*}$word
    }
  }
  return $names
}

# Returns one {direction port {missing bound and edge pairs}} per port that lacks a delay
proc ports_without_delays {inputs outputs} {
  global port_delay
  array unset port_delay
  set handle [file tempfile written_sdc ufd_ports.sdc]
  close $handle
  write_sdc -no_timestamp $written_sdc
  set reader [interp create -safe]
  $reader eval {proc unknown {args} {}}
  $reader alias set_input_delay note_port_delay input
  $reader alias set_output_delay note_port_delay output
  $reader alias get_ports sdc_object_names
  $reader alias get_clocks sdc_object_names
  $reader invokehidden source $written_sdc
  interp delete $reader
  file delete $written_sdc

  set lacking {}
  foreach {direction ports} [list input $inputs output $outputs] {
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
        lappend lacking [list $direction $port $absent]
      }
    }
  }
  return $lacking
}
