proc slack_text {slack} {
  if {$slack > 1e29} {
    return none
  }
  return [format %.2f $slack]
}

# worst slack at each corner and signal nets left without wires, after extraction
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %s hold %s" $corner \
    [slack_text [worst_slack -max -corner $corner]] \
    [slack_text [worst_slack -min -corner $corner]]]
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# hold repair names its buffers hold<n>
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $report "hold_buffers $hold_buffers"
close $report
