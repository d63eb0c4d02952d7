# Further detailed routing while violations are left. The router stops early
# when the violations it has left sit at fixed pins or straps, and a further
# call starts from its wires and often clears them, so we call it up to three
# more times and stop once a call no longer lowers the count.
proc drc_count {report} {
  if {![file exists $report]} {
    return 0
  }
  set count 0
  set file [open $report]
  while {[gets $file line] >= 0} {
    if {[regexp {^\s*violation type} $line]} {
      incr count
    }
  }
  close $file
  return $count
}

set report $::env(REPORTS_DIR)/5_route_drc.rpt
set count [drc_count $report]

for {set call 1} {$call <= 3 && $count > 0} {incr call} {
  puts "route again: $count violations before call $call"
  detailed_route -output_drc $report -droute_end_iter 64 -verbose 1
  set last $count
  set count [drc_count $report]
  if {$count >= $last} {
    break
  }
}
puts "route again: $count violations left"
