# Worst setup and hold slack of each corner, and signal nets left without wires

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach scene [sta::scenes] {
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts $report [format "corner %s setup %.2f hold %.2f" [$scene name] $setup $hold]
}

# A net of two or more pins needs a wire. Power nets are drawn by the grid.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"
close $report
