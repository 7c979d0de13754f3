set async_pins [get_pins -quiet -hierarchical {*/RESET_B */SET_B}]
if { [llength $async_pins] > 0 } {
  unset_path_exceptions -to $async_pins
}
