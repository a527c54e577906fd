# WORST SLACK BY CORNER
set report [open $::env(REPORTS_DIR)/6_route_checks.rpt w]
puts $report "corner setup_ps hold_ps"
foreach corner $::env(CORNERS) {
  puts $report [format "%s %.1f %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# NETS WITHOUT WIRES
# Signal and clock nets with two or more pins must carry wire. Supply nets are
# drawn by the grid and left out.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
