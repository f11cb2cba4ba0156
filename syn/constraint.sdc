# ============================================================================
# constraint.sdc : 96 MHz clock and port delays
# ============================================================================

set clk_period 10.417

# ============================================================================
# Clock
# ============================================================================

set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

# ============================================================================
# Port delays
# ============================================================================

# Neighbouring blocks use 30 percent of the cycle on each side. Every output
# holds its old value for at least 0.1 ns after the clock, and every input
# relies on exactly that.
set io_max      [expr {$clk_period * 0.30}]
set input_min   0.10
set output_min  -0.10

set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_property $port name] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $io_max     -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $io_max     -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ============================================================================
# Asynchronous reset
# ============================================================================

# rst_n only clears flops asynchronously. Its release is synchronized before
# it reaches the design, so no path from the port is timed.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
