# the platform grid, plus a grid over each SRAM macro: the macro supply pins
# are Metal4 straps, which horizontal Metal5 stripes join to the core grid's
# TopMetal1 stripes
source $::env(PLATFORM_DIR)/pdn.tcl

add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend sram_masters [$master getName]
  }
}

if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -name {sram} -cells [lsort -unique $sram_masters] -voltage_domains {CORE} \
    -orient {R0 R180 MX MY}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {20.0} -offset {5.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
