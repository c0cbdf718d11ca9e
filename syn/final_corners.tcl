set report [file join $::env(REPORTS_DIR) 6_finish_corners.rpt]
set channel [open $report w]
close $channel

# worst paths per corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "== $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -endpoint_path_count 1 >> $report
  }
}

# signal nets without wires
set routed 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] in {NULL ""}} {
    incr open
  } else {
    incr routed
  }
}
set channel [open $report a]
puts $channel "== nets"
puts $channel "routed $routed"
puts $channel "open $open"
close $channel
