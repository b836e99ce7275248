# worst slack at each corner and signal nets left without wires, after extraction
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.2f hold %.2f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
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
close $report
