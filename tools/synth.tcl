lassign $argv root out_dir platform threads seed
if {$seed eq ""} {
  set seed 0
}

set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef
set macros {fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64}
set units {rqt rfa rse hom snp biv lnk cfg}

# slow corner, rvt cells, macros last because the first library sets the units
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $lef_dir/$macro.lef
}

# cells the platform bars from synthesis
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port

# design
set sources {}
set list [open $root/rtl/aeg.f r]
foreach line [split [read $list] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $root/$line
}
close $list

# registers keep their polarity so the netlist can be proved against the rtl
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

# units stay modules so each has its own area and paths
set_keep_hierarchy {*}[lmap unit $units {string cat aeg_ $unit}]

read_rtl -top aeg_top -include $root/rtl/include {*}$sources
read_sdc $root/syn/aeg_top.sdc

# the seed draws the order in which gates are met
synthesize -seed $seed

# results
proc unit_of {name} {
  if {[regexp {^u_([a-z]+)/} $name -> unit]} {
    return $unit
  }
  return top
}

set area 0.0
set macro_area 0.0
foreach unit [concat $units top] {
  set unit_area($unit) 0.0
  set unit_cells($unit) 0
  set unit_ends($unit) {}
}
set registers [all_registers -cells]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {![info exists unit_area($unit)]} {
    set unit top
  }
  set cell_area [get_property $cell area]
  set area [expr {$area + $cell_area}]
  set unit_area($unit) [expr {$unit_area($unit) + $cell_area}]
  incr unit_cells($unit)
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + $cell_area}]
    lappend unit_ends($unit) $cell
  }
}
foreach cell $registers {
  set unit [unit_of [get_full_name $cell]]
  if {[info exists unit_ends($unit)]} {
    lappend unit_ends($unit) $cell
  }
}

proc negative_slack_of {pins} {
  set total 0.0
  foreach pin $pins {
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack ne "" && $pin_slack < 0} {
      set total [expr {$total + $pin_slack}]
    }
  }
  return $total
}

proc worst_slack_of {pins} {
  set slack 1e30
  foreach pin $pins {
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack < $slack} {
      set slack $pin_slack
    }
  }
  return $slack
}

# a unit is judged by the paths that end in it, aeg_rse by those through it
set report [open $out_dir/summary.txt w]
puts $report "wns_ps [format %.1f [worst_slack -max]]"
puts $report "tns_ps [format %.1f [total_negative_slack -max]]"
puts $report "cells [llength [get_cells *]]"
puts $report "area_um2 [format %.1f $area]"
puts $report "macro_area_um2 [format %.1f $macro_area]"
puts $report "unit worst_slack_ps cells area_um2"
foreach unit [concat $units top] {
  if {[llength $unit_ends($unit)] > 0} {
    set pins [get_pins -quiet -of_objects $unit_ends($unit) -filter "direction == input"]
  } else {
    set pins [get_pins -quiet -of_objects [get_cells -quiet u_$unit/*] -filter "direction == output"]
  }
  set slack [worst_slack_of $pins]
  puts $report [format "aeg_%s %.1f %d %.1f" $unit $slack $unit_cells($unit) $unit_area($unit)]
  set unit_tns($unit) [negative_slack_of $pins]
}
foreach unit [concat $units top] {
  puts $report [format "unit_tns_ps aeg_%s %.1f" $unit $unit_tns($unit)]
}
close $report

report_results
report_cell_usage
report_estimate -path_count 4
report_checks -path_count 20 -format end
foreach unit $units {
  puts "worst path aeg_$unit"
  if {[llength $unit_ends($unit)] > 0} {
    report_checks -to $unit_ends($unit) -path_count 1
    report_checks -to $unit_ends($unit) -path_count 10 -format end
  } else {
    report_checks -through [get_cells -quiet u_$unit/*] -path_count 1
  }
}

write_netlist $out_dir/aeg_top.v
