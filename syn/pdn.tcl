# GLOBAL CONNECTIONS
# The SRAM array supply VDDARRAY! joins the core supply, because the unit has
# one power domain.
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5}
add_pdn_stripe -grid {core} -layer {Metal1} -width {0.44} -followpins -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# SRAM GRID
# The macros bring VDD!, VDDARRAY! and VSS! out on vertical Metal4. Horizontal
# Metal5 stripes across each macro join them and reach the TopMetal1 stripes
# of the core grid. A halo of 1 um keeps the core grid's vias on the row rail
# that runs along a macro edge. At 2 um such a rail had no via up over the
# whole length of the macro.
set block [ord::get_db_block]
set has_macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set has_macros 1
    break
  }
}
if {$has_macros} {
  define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -default -halo {1.0 1.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {12.0} -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
