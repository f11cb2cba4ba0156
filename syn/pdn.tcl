# ============================================================================
# pdn.tcl : SG13G2 power grid with SRAM macro straps
# ============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# ============================================================================
# Macro supply pins
# ============================================================================

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# ============================================================================
# Macro grid
# ============================================================================

# The macros bring their supplies up as Metal4 stripes. Horizontal Metal5
# stripes cross them and meet the TopMetal1 stripes of the core grid.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -default -halo {2.0 2.0}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.80} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
