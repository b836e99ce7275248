# the asap7 libraries count time in ps
set clock_period 1667

# a unit without a clock port is timed against a clock of the same period at its ports
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}

# port timing
# the register on the other side of every port hangs on the same clock tree as this unit's
# registers, so it launches and captures later than the clock port by about the tree's
# insertion delay. until the tree is built the clock is ideal and the delays count from the
# clock port. the clock tree step then names a register whose clock arrives at the median of
# this unit's registers (port_reference.tcl) and reads this file again, and every port delay
# counts from that register's clock pin, as it arrives at each corner.
set port_reference {}
if {[info exists ::aeg_port_reference]} {
  set port_reference [list -reference_pin $::aeg_port_reference]
}

# the register on the other side may clock up to 50 ps before or after the reference register
set skew_allowance 50

# ports between units
# a neighbouring unit launches from a register with at most a few gates before the border
# and captures into a register behind a few gates, and keeps 300 ps of the period. its clock
# may come 50 ps late at launch or early at capture, so each port gives it 350 ps and a path
# that only passes through the unit keeps 967 ps.
set unit_budget 300
set unit_delay_max [expr {$unit_budget + $skew_allowance}]

# an input changes no earlier than a neighbour's fastest clock to output at the fast corner,
# about 30 ps after the neighbour's clock
set unit_input_min [expr {30 - $skew_allowance}]

# the neighbour's register holds its input up to 10 ps after its clock
set unit_output_min [expr {-10 - $skew_allowance}]

set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -clock clk -max $unit_delay_max {*}$port_reference $unit_inputs
set_input_delay -clock clk -min $unit_input_min {*}$port_reference $unit_inputs
set_output_delay -clock clk -max $unit_delay_max {*}$port_reference $unit_outputs
set_output_delay -clock clk -min $unit_output_min {*}$port_reference $unit_outputs

# ports of the whole design keep the budgets of aeg_top.sdc, which replace those above
# the partner launches from and captures into a register with at most a few gates beside it
# and keeps 400 ps of the period, plus the same 50 ps of clock offset. its shortest clock to
# output is 60 ps, and its input keeps at least 50 ps of wire and gates ahead of its
# register, as the interface specification gives under clock and reset
set top_delay_max [expr {400 + $skew_allowance}]
set top_input_min [expr {60 - $skew_allowance}]
set top_output_min [expr {50 - $skew_allowance}]
set top_inputs [get_ports -quiet {llc_req_valid llc_req_opc llc_req_addr* llc_wb_valid
  llc_wb_opc llc_wb_addr* llc_wb_data* llc_rsp_ready llc_snp_ready llc_snp_rsp_valid
  llc_snp_rsp_tag* llc_snp_rsp_state* llc_snp_rsp_data* mem_req_ready mem_rsp_valid
  mem_rsp_tag* mem_rsp_write mem_rsp_data* lnk_tx_ready* lnk_rx_valid* lnk_rx_flit* psel
  penable pwrite paddr* pwdata* pstrb* pprot*}]
set top_outputs [get_ports -quiet {llc_req_ready llc_wb_ready llc_rsp_valid llc_rsp_addr*
  llc_rsp_state* llc_rsp_data* llc_snp_valid llc_snp_opc* llc_snp_addr* llc_snp_tag*
  llc_snp_rsp_ready mem_req_valid mem_req_write mem_req_addr* mem_req_tag* mem_req_data*
  mem_rsp_ready lnk_tx_valid* lnk_tx_flit* lnk_rx_ready* pready prdata* pslverr irq}]

# the same name is an input of one unit and an output of another, so each list keeps its own
# direction
foreach port $top_inputs {
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock clk -max $top_delay_max {*}$port_reference $port
    set_input_delay -clock clk -min $top_input_min {*}$port_reference $port
  }
}
foreach port $top_outputs {
  if {[get_property $port direction] eq "output"} {
    set_output_delay -clock clk -max $top_delay_max {*}$port_reference $port
    set_output_delay -clock clk -min $top_output_min {*}$port_reference $port
  }
}

# a path from an input straight to an output lies between two neighbours whose own minimum
# budgets already cover its hold, so only its setup is timed here. a unit without registers
# is left with no hold check.
set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]

# straps are tied at the board and never change while the clock runs
set strap_ports [get_ports -quiet {socket_id[*] socket_present[*]}]

if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
