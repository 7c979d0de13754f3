# Set before the first repair, so that no step gives a kept module a new port
set_opt_config -keep_module_ports 1

source [file join [file dirname [file normalize [info script]]] .. pnr floorplan_pre.tcl]
