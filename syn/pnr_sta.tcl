# ============================================================================
# pnr_sta.tcl : setup and hold of a finished layout per corner
# ============================================================================

# The flow reports only the worst corner, so the routed design is timed again
# here at each corner with the parasitics extracted by the flow's final step.

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
set results  $::env(RBD_RESULTS)

# ============================================================================
# Libraries
# ============================================================================

define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [glob $sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
foreach lib [glob $sram/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib] {
  read_liberty -corner fast $lib
}

# ============================================================================
# Design
# ============================================================================

read_db   $results/6_final.odb
read_sdc  $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# ============================================================================
# Routing
# ============================================================================

# Every signal net with two or more pins must have a wire, and each one that
# has none is named in an ODB warning
puts "RBD routed [design_is_routed -verbose]"

# ============================================================================
# Figures
# ============================================================================

foreach corner {slow fast} {
  puts [format "RBD corner %s setup_ws %.3f setup_tns %.3f hold_ws %.3f hold_tns %.3f" \
    $corner \
    [worst_slack -corner $corner -max] \
    [total_negative_slack -corner $corner -max] \
    [worst_slack -corner $corner -min] \
    [total_negative_slack -corner $corner -min]]
}
