# Layout figures after the final extraction, read by pnr_report.py
set block [ord::get_db_block]
set report [file join $::env(REPORTS_DIR) 6_layout.rpt]
set stream [open $report w]

# Slack per corner, converted from the seconds that the STA call returns
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check path} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $path]
    puts $stream [format "slack %s %s %.3f" $corner $check [expr {$slack * 1e9}]]
  }
}

# Clock insertion delay per corner at the rising edge, earliest and latest sink, to hold against
# the latency of clk_io in the SDC
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner -digits 3
  set text [sta::redirect_string_end]
  if {[regexp -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency$} $text -> early late]} {
    puts $stream "insertion $corner $early $late"
  }
}

# Max transition per corner. The first report gives the pin with the least slack, the second
# every violating pin. The lines are left out when the report cannot be read, so that
# pnr_report.py fails on them.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_check_types -max_slew -scenes $corner -digits 3 -no_line_splits
  set worst [sta::redirect_string_end]
  sta::redirect_string_begin
  report_check_types -max_slew -scenes $corner -violators -digits 3 -no_line_splits
  set violators [sta::redirect_string_end]
  set pin_line {^(\S+)\s+([-0-9.]+)\s+([-0-9.]+)\s+([-0-9.]+) \((VIOLATED|MET)\)$}
  if {[regexp -line $pin_line $worst -> pin limit slew slack]} {
    puts $stream "slew $corner $slew $limit $slack $pin"
  } else {
    puts "layout_report: unread max slew report at the $corner corner: $worst"
  }
  set listed 0
  set unread 0
  foreach line [split $violators "\n"] {
    if {[regexp $pin_line [string trim $line] -> pin limit slew slack state] && $state == "VIOLATED"} {
      incr listed
    } elseif {[string match "*VIOLATED*" $line]} {
      incr unread
    }
  }
  if {$unread == 0} {
    puts $stream "slew_violations $corner $listed"
  } else {
    puts "layout_report: $unread unread max slew violators at the $corner corner"
  }
}

# Kind of a layout cell, from the names that the flow's steps give the cells they add. Clock-tree
# synthesis names its buffers clkbuf_* and delaybuf_* (the latter balance the macro and register
# trees) and its dummy loads clkload<n>, hold repair names its delay cells hold<n> and antenna
# repair its diodes ANTENNA_<n>. Tie cells are named after their load, so they are known by master.
# Every other cell, port buffers and timing repair included, counts as logic.
proc cell_kind {inst_name master_name} {
  if {$master_name == "sg13g2_antennanp" || [string match "ANTENNA_*" $inst_name]} {
    return antenna
  }
  if {$master_name in {sg13g2_tiehi sg13g2_tielo}} {
    return tie
  }
  if {[regexp {^(clkbuf_|delaybuf_\d+_|clkload\d+$)} $inst_name]} {
    return clock
  }
  if {[regexp {^hold\d+$} $inst_name]} {
    return hold
  }
  return logic
}

# Cells and area, with fill cells (no signal pins) left out
array set kinds {logic 0 clock 0 hold 0 antenna 0 tie 0}
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  set signal_pins 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] != "POWER" && [$mterm getSigType] != "GROUND"} {
      incr signal_pins
    }
  }
  if {$signal_pins > 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    incr kinds([cell_kind [$inst getName] [$master getName]])
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $stream "cells $cells"
foreach kind {logic clock hold antenna tie} {
  puts $stream "cells_$kind $kinds($kind)"
}
puts $stream "macros $macros"
puts $stream [format "cell_area %.0f" $cell_area]
puts $stream [format "macro_area %.0f" $macro_area]
puts $stream [format "core_area %.0f" $core_area]

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $stream "unrouted $unrouted"

# Group of a violating endpoint
proc endpoint_group {path_end} {
  set pin [$path_end pin]
  if {[$pin is_top_level_port]} {
    return output
  }
  if {[[[sta::sta_to_db_inst [$pin instance]] getMaster] isBlock]} {
    return macro
  }
  if {[$path_end check_role] in {setup hold}} {
    return flop
  }
  return other
}

# Endpoints with negative slack per corner, worst first
set violation_limit 200
puts $stream "violation_limit $violation_limit"
foreach corner $::env(CORNERS) {
  foreach {check path} {setup max hold min} {
    set ends [find_timing_paths -path_delay $path -scenes $corner -group_path_count $violation_limit \
      -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    foreach path_end [lrange $ends 0 [expr {$violation_limit - 1}]] {
      if {[$path_end slack] < 0} {
        set slack [expr {[$path_end slack] * 1e9}]
        puts $stream [format "%s_violation %s %.3f %s %s" $check $corner $slack \
          [endpoint_group $path_end] [get_full_name [$path_end pin]]]
      }
    }
  }
}

# Endpoints that no clock or external delay constrains. The line is left out when the warning
# cannot be read, so that pnr_report.py fails on it.
sta::redirect_string_begin
check_setup -unconstrained_endpoints
set text [sta::redirect_string_end]
if {[string trim $text] == ""} {
  puts $stream "unconstrained_endpoints 0"
} elseif {[regexp {There (?:is|are) (\d+) unconstrained endpoint} $text -> count]} {
  puts $stream "unconstrained_endpoints $count"
} else {
  puts "layout_report: unread check_setup output: $text"
}

# Ports other than the clock without both a minimum and a maximum external delay
source [file join $::env(UFD_ROOT) syn port_delays.tcl]
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni $clock_ports} {
    lappend inputs $port
  }
}
set ports_without_delays 0
foreach entry [ports_without_delays $inputs [all_outputs]] {
  lassign $entry direction name absent
  set missing {}
  foreach extreme {min max} {
    if {[lsearch -glob $absent "$extreme *"] >= 0} {
      lappend missing $extreme
    }
  }
  incr ports_without_delays
  puts $stream "port_without_delay $direction $name [join $missing ,]"
}
puts $stream "ports_without_delays $ports_without_delays"
close $stream
