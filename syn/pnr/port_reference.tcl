# after the clock tree: port delays from the median register, then the repair that the clock
# tree step skips so that it sees them
set arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] \
    [get_property $pin arrival_min_rise] [get_full_name $pin]]
}

set report [open $::env(REPORTS_DIR)/4_port_reference.rpt w]
if {[llength $arrivals] > 0} {
  set arrivals [lsort -real -index 0 $arrivals]
  set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
  set early [lsort -real -index 1 $arrivals]
  puts $report "registers [llength $arrivals]"
  puts $report [format "slow %.1f to %.1f" [lindex $arrivals 0 0] [lindex $arrivals end 0]]
  puts $report [format "fast %.1f to %.1f" [lindex $early 0 1] [lindex $early end 1]]
  puts $report [format "reference %s slow %.1f fast %.1f" [lindex $median 2] \
    [lindex $median 0] [lindex $median 1]]

  # drop the delays from the clock port before reading them again from the reference
  unset_input_delay -clock [get_clocks clk] [all_inputs -no_clocks]
  unset_output_delay -clock [get_clocks clk] [all_outputs]
  set ::aeg_port_reference [get_pins [lindex $median 2]]
  read_sdc [file join [file dirname [info script]] unit.sdc]
  set_propagated_clock [all_clocks]
} else {
  puts $report "registers 0"
}
close $report

estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose

# the flow's clock tree report ran before this hook
report_metrics 4 "cts final"
