# Worst slack of each check at each corner, and nets left without wires,
# after extraction of the routed block
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold_slack $corner [format %.1f [worst_slack -min -corner $corner]]"
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
