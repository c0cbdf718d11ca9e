# gatesyn tools/synth.tcl TOP LIST SDC OUT_DIR THREADS DONT_USE LIB...
lassign $argv top list sdc out_dir threads dont_use
set libs [lrange $argv 6 end]

# file list: +define+, +incdir+ and nested -f
proc read_list {path} {
  global sources defines includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach word [regsub -all -line {//.*$|#.*$} $text {}] {
    if {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_list $word
    } else {
      lappend sources $word
    }
  }
}
set sources {}
set defines {}
set includes {}
read_list $list

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

set options [list -top $top]
foreach define $defines {
  lappend options -define $define
}
foreach dir $includes {
  lappend options -include $dir
}
set_design_rules -same_polarity
# copies of registers with more readers than SYNTH_COPY_FANOUT, for a layout
# that spreads their readers far (the whole top); the equivalence check
# pairs registers one to one, so the unit layouts take none, and registers
# with a reset stay single, as the constraints name their reset pins
if {[info exists ::env(SYNTH_COPY_FANOUT)] && $::env(SYNTH_COPY_FANOUT) ne ""} {
  # registers without a reset may then be copied; their power-up is unknown
  set_register_policy -unreset free
  set_register_copies -max_fanout $::env(SYNTH_COPY_FANOUT)
}
read_rtl {*}$options {*}$sources
read_sdc -read_dir [file dirname $sdc] $sdc

# inner stages for the equivalence check
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

file mkdir $out_dir
write_netlist $out_dir/$top.v

# report sections; the setup verdict is the layout estimate, which counts
# the buffers that the layout adds, while the ideal-clock timing does not
set report $out_dir/$top.rpt
set channel [open $report w]
close $channel
foreach {heading command} {
  "results" {report_results}
  "estimate" {report_estimate -path_count 4}
  "area" {report_design_area}
  "ideal worst slack" {report_worst_slack -max -digits 1}
  "ideal total negative slack" {report_tns -max -digits 1}
  "ideal paths" {report_checks -path_count 10 -format end}
  "ideal worst path" {report_checks -path_count 1}
  "cells" {report_cell_usage}
} {
  set channel [open $report a]
  puts $channel "== $heading"
  close $channel
  eval $command >> $report
  set channel [open $report a]
  puts $channel ""
  close $channel
}
