# ============================================================================
# sta.tcl : slow-corner setup timing of one synthesized netlist
# ============================================================================
#
# Reads the netlist in RBD_NETLIST (top RBD_TOP) with the slow-corner
# standard cell and SRAM macro libraries and the project's constraints. Before
# placement the resets are unbuffered, so the register-to-register figure
# times register data pins only; the port figures use the SDC port budgets.

read_liberty $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob -nocomplain $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $::env(RBD_NETLIST)
link_design $::env(RBD_TOP)
read_sdc $::env(RBD_SDC)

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
