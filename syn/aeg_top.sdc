# the asap7 libraries count time in ps
set clock_period 1667

# the bridge, its links and the llc port share this clock
create_clock -name clk -period $clock_period [get_ports clk]

# the port delays count from the clock at the registers, so the layout estimate
# of synthesis must not add its own clock tree to the registers alone
set_clock_latency 0 [get_clocks clk]

# port budgets
# every partner launches from and captures into a register with at most a
# few gates beside it and keeps 400 ps outside. the partner's clock reaches
# its register within 50 ps of the bridge's own registers, so an input may
# change 450 ps after the edge and an output must be there 450 ps before
# the next, which leaves 1217 ps inside. its shortest clock to output is
# 60 ps and its input keeps at least 50 ps ahead of its register, so an
# input changes no earlier than 10 ps after the edge and an output may
# change from the edge on. the clock is ideal here, so the edge at the port
# and at the registers is the same.
set partner_budget 400
set skew_allowance 50
set port_delay_max [expr {$partner_budget + $skew_allowance}]
set port_input_min [expr {60 - $skew_allowance}]
set port_output_min [expr {50 - $skew_allowance}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_input_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_output_min [all_outputs]

# asynchronous reset
# rst_n drives only the clear pins of the two-stage reset synchronizer. it
# is asserted at any time and released through the synchronizer, so the
# port has no timing relation to clk and its paths are false. the release
# from the synchronizer to every register stays timed.
set_false_path -from [get_ports rst_n]

# straps
# socket_id and socket_present are tied at the board and never change while
# the clock runs, so no path starts at them.
set_false_path -from [get_ports {socket_id[*] socket_present[*]}]
