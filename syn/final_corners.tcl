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

# the worst path between every two units of the whole top, from the worst
# path to each endpoint; a unit is the first level of the instance name
proc path_unit {pin} {
  set name [get_full_name $pin]
  if {![regexp {^(.*)/[^/]+$} $name -> instance]} {
    return port
  }
  if {[regexp {^\\?([^.]+)\.} $instance -> unit]} {
    return $unit
  }
  return top
}

if {$::env(DESIGN_NAME) eq "hvf_top"} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      set lines {}
      set failed [catch {
        set worst [dict create]
        foreach end [find_timing_paths -path_delay $delay -corner $corner \
            -group_path_count 10000000 -endpoint_path_count 1] {
          set start [get_property $end startpoint]
          set stop [get_property $end endpoint]
          set pair "[path_unit $start] [path_unit $stop]"
          if {[lindex $pair 0] eq [lindex $pair 1]} {
            continue
          }
          set slack [get_property $end slack]
          if {![dict exists $worst $pair] || $slack < [lindex [dict get $worst $pair] 0]} {
            dict set worst $pair [list $slack [get_full_name $start] [get_full_name $stop]]
          }
        }
        dict for {pair path} $worst {
          lappend lines "$pair [format %.1f [lindex $path 0]] [lindex $path 1] [lindex $path 2]"
        }
      } message]
      set channel [open $report a]
      puts $channel "== $corner $delay between units"
      if {$failed} {
        puts $channel "error $message"
      } else {
        puts $channel [join [lsort -real -index 2 $lines] \n]
      }
      close $channel
    }
  }
}
