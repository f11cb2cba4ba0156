# ============================================================================
# sta.tcl : slow-corner setup timing of one synthesized netlist
# ============================================================================

# Reads RBD_NETLIST (top RBD_TOP) with the slow-corner libraries and the
# project's constraints. As the flow's floorplan step does, the buffers that
# ABC put after most gates are removed. Synthesis leaves high-fanout nets
# unbuffered, so gain-based buffering follows, with no placement and no wire
# parasitics.
# Resets are unbuffered before placement, so the register-to-register figure
# times register data pins only.

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $sram/lef/RM_IHPSG13_*.lef] {
  read_lef $lef
}
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $::env(RBD_NETLIST)
link_design $::env(RBD_TOP)
read_sdc $::env(RBD_SDC)

# Buffering
remove_buffers
repair_design -pre_placement -buffer_gain 4

# Reports
set reg_clk  [all_registers -clock_pins]
set reg_data [all_registers -data_pins]

puts "RBD register-to-register paths"
report_checks -path_delay max -from $reg_clk -to $reg_data \
  -group_path_count 20 -endpoint_path_count 1 -format end
puts "RBD worst register-to-register path"
report_checks -path_delay max -from $reg_clk -to $reg_data -fields {fanout}
puts "RBD input-to-register paths"
report_checks -path_delay max -from [all_inputs -no_clocks] -to $reg_data \
  -group_path_count 3 -format end
puts "RBD register-to-output paths"
report_checks -path_delay max -to [all_outputs] -group_path_count 3 -format end

# Buffered netlist for the timing of rbd_top
if {[info exists ::env(RBD_NETLIST_OUT)]} {
  write_verilog $::env(RBD_NETLIST_OUT)
}
