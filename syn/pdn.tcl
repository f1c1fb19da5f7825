# =============================================================================
# pdn.tcl : power grid of a unit with SRAM macros
# =============================================================================

# -----------------------------------------------------------------------------
# Global connections
# -----------------------------------------------------------------------------
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}

# SRAM periphery and array supplies share the core supply
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5}
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
  -followpins -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
# The macro supplies are Metal4 straps: VDD! in the bottom 39 um, VDDARRAY!
# above it and VSS! over the full height. Metal5 stripes at a 20 um pitch cross
# every strap at least once in each orientation and reach the TopMetal1 grid.
set sram_masters {}
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    if {[string match RM_IHPSG13_* [$master getName]]} {
      lappend sram_masters [$master getName]
    }
  }
}

if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -cells $sram_masters -name {sram} -voltage_domains {CORE} \
    -halo {2.0 2.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {20.0} \
    -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
