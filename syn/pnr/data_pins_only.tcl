set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
