# Power grid of the platform plus a grid over the SRAM macros
source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM supplies
# The array supply has its own pins on the macro, and both join the core VDD.
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# SRAM grid
# The macro pins are Metal4 rails, so horizontal Metal5 stripes cross them
# and carry the supply up to the TopMetal1 stripes of the core grid.
set sram_cells [list]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend sram_cells [$master getName]
  }
}

if {[llength $sram_cells] > 0} {
  define_pdn_grid -macro -name {sram} -voltage_domains {CORE} \
    -cells [lsort -unique $sram_cells] -halo {1.0 1.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {10.0} -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
