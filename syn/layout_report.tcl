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

# Kind of a layout cell, from the names that the flow's steps give the cells they add: the
# clock tree's buffers and dummy loads, hold repair's delay buffers, antenna diodes and tie cells.
# Every other cell, port buffers and timing repair included, counts as logic.
proc cell_kind {inst_name master_name} {
  if {[string match -nocase "*antenna*" $master_name]} {
    return antenna
  }
  if {[string match "sg13g2_tie*" $master_name]} {
    return tie
  }
  if {[string match "clkbuf_*" $inst_name] || [string match "clkload*" $inst_name] \
      || [string match "cts_*" $inst_name]} {
    return clock
  }
  if {[string match "hold*" $inst_name]} {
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
close $stream
