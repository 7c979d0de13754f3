# SIGN-OFF FIGURES
set signoff_report $::env(REPORTS_DIR)/signoff.rpt
set paths_report $::env(REPORTS_DIR)/signoff_paths.rpt
file delete -force $signoff_report $paths_report
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set out [open $signoff_report a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $check -corner $corner -format slack_only -digits 3 >> $signoff_report
    report_checks -path_delay $check -corner $corner -group_path_count 5 -digits 3 >> $paths_report
  }
}

# Every signal net with two or more pins must carry wires.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set out [open $signoff_report a]
puts $out "unrouted nets $unrouted"
close $out
