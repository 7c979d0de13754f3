# Synthesis of one build, with the latest paths of the layout estimate in the log.
# Words: netlist, top module, constraints, file list, then -lef, -lib (macros last) and -src
# each followed by files, and -aim followed by the share of the period to build for.
set netlist [lindex $argv 0]
set top [lindex $argv 1]
set sdc [lindex $argv 2]
set file_list [lindex $argv 3]
set lefs {}
set libs {}
set sources {}
set aim 1
set kind ""
foreach word [lrange $argv 4 end] {
  if {[string match "-*" $word]} {
    set kind $word
  } elseif {$kind eq "-lef"} {
    lappend lefs $word
  } elseif {$kind eq "-lib"} {
    lappend libs $word
  } elseif {$kind eq "-src"} {
    lappend sources $word
  } elseif {$kind eq "-aim"} {
    set aim $word
  } else {
    error "unknown word $word"
  }
}

# FILE LIST
set options [list -top $top -define DLN_SRAM_MACROS]
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {[regexp {^\+incdir\+(.*)$} $line -> folder]} {
    lappend options -include $folder
  } elseif {[regexp {^\+define\+(.*)$} $line -> definition]} {
    lappend options -define $definition
  } elseif {$line ne "" && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $channel

# SYNTHESIS
set_thread_count 8
set_layout_estimate -figures [list aim $aim]
foreach lib $libs {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
synthesize
write_netlist $netlist

# LATEST PATHS
report_estimate -path_count 4

# APB INPUTS
# The latest path from an APB input, whole and as one line for the make log. It must end at a
# register of csr, because no APB input may reach another unit in the cycle it arrives.
set apb_inputs [get_ports {psel penable pwrite paddr[*] pwdata[*] pstrb[*]}]
report_checks -path_count 1 -from $apb_inputs
report_checks -path_count 1 -format end -from $apb_inputs
