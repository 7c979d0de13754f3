# The reset tree is buffered only at placement, so the floorplan's timing
# repair sees data pins only; floorplan_post.tcl lifts this before the
# constraints are written.
set async_pins [get_pins -quiet -hierarchical {*/RESET_B */SET_B}]
if { [llength $async_pins] > 0 } {
  set_false_path -to $async_pins
}
