# the reset arrives from the top's synchronizer, and registers keep their polarity so the
# netlist can be proved against the rtl
set_reset_inputs rst_n
set_design_rules -same_polarity
