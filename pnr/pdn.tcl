# SUPPLY NETS
add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
add_global_connection -net VDD -pin_pattern {^VDD!$}
add_global_connection -net VDD -pin_pattern {^VDDARRAY!$}
add_global_connection -net VSS -pin_pattern {^VSS!$}
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# CORE GRID
define_pdn_grid -name core_grid -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid core_grid -layers {TopMetal1 TopMetal2} -widths 5.0 -spacings 2.0 -core_offsets 4.5
add_pdn_stripe -grid core_grid -layer Metal1 -width 0.44 -followpins -extend_to_core_ring
add_pdn_stripe -grid core_grid -layer TopMetal1 -width 2.2 -pitch 75.6 -offset 13.6 -extend_to_core_ring
add_pdn_stripe -grid core_grid -layer TopMetal2 -width 2.2 -pitch 75.6 -offset 13.6 -extend_to_core_ring
add_pdn_connect -grid core_grid -layers {Metal1 TopMetal1}
add_pdn_connect -grid core_grid -layers {TopMetal1 TopMetal2}

# SRAM GRID
# The macros bring VDD!, VDDARRAY! and VSS! up on vertical Metal4 straps only,
# so horizontal Metal5 stripes cross every strap and carry them to TopMetal1.
set sram_cells {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend sram_cells [[$inst getMaster] getName]
  }
}
if { [llength $sram_cells] > 0 } {
  define_pdn_grid -macro -name sram_grid -cells [lsort -unique $sram_cells] -voltage_domains CORE -halo {2 2}
  add_pdn_stripe -grid sram_grid -layer Metal5 -width 2.0 -spacing 6.0 -pitch 20.0 -offset 4.0
  add_pdn_connect -grid sram_grid -layers {Metal4 Metal5}
  add_pdn_connect -grid sram_grid -layers {Metal5 TopMetal1}
}
