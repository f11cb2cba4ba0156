# ============================================================================
# top_sta.tcl : rbd_top timed from its glue and unit netlists
# ============================================================================

# The unit netlists were buffered by syn/sta.tcl and the glue is wiring, so no
# buffering is done here. As in the unit runs, only register data pins are
# timed, because resets are unbuffered before placement.

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# ============================================================================
# Libraries
# ============================================================================

read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $sram/lef/RM_IHPSG13_*.lef] {
  read_lef $lef
}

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
# Netlists
# ============================================================================

read_verilog $::env(RBD_GLUE)
foreach netlist $::env(RBD_UNIT_NETLISTS) {
  read_verilog $netlist
}
link_design rbd_top
read_sdc $::env(RBD_SDC)

# ============================================================================
# Cells, area and macros
# ============================================================================

set cells  0
set macros [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  set master [[$inst getMaster] getName]
  if {[string match RM_IHPSG13_* $master]} {
    dict incr macros $master
  }
}
puts "RBD figure cells $cells"
report_design_area
dict for {master count} $macros {
  puts "RBD macro $master $count"
}
puts "RBD figure macros [tcl::mathop::+ 0 {*}[dict values $macros]]"

# ============================================================================
# Slack by path class
# ============================================================================

set reg_clk  [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
set inputs   {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend inputs $port
  }
}
set outputs [all_outputs]

# Worst slack and the sum of negative endpoint slacks of one class, in ns
proc class_slack {name corner delay from to} {
  set worst [find_timing_paths -path_delay $delay -corner $corner \
    -from $from -to $to -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    puts "RBD slack $name $corner $delay none"
    return
  }
  # A new search frees the paths of the last one, so the slack is read first
  set wns [sta::format_time [[lindex $worst 0] slack] 4]
  set failing [find_timing_paths -path_delay $delay -corner $corner \
    -from $from -to $to -group_path_count 1000000 -endpoint_path_count 1 \
    -slack_max 0.0]
  set tns 0.0
  foreach path $failing {
    set tns [expr {$tns + [sta::format_time [$path slack] 4]}]
  }
  puts [format "RBD slack %s %s %s wns %.3f tns %.3f endpoints %d" $name $corner $delay \
    $wns $tns [llength $failing]]
}

foreach corner {slow fast} {
  foreach delay {max min} {
    class_slack reg_to_reg    $corner $delay $reg_clk $reg_data
    class_slack input_to_reg  $corner $delay $inputs  $reg_data
    class_slack reg_to_output $corner $delay $reg_clk $outputs
  }
}

# ============================================================================
# Paths across unit boundaries
# ============================================================================

# Every net of rbd_top's own level joins a unit to another unit, to the glue
# or to a port, so a path through one of them crosses a unit boundary. In the
# flat design only the nets inside a unit carry a hierarchy divider.
set top_nets {}
foreach net [get_nets *] {
  if {[string first "/" [get_full_name $net]] < 0} {
    lappend top_nets $net
  }
}
puts "RBD figure top_nets [llength $top_nets]"

foreach {corner delay} {slow max fast min} {
  puts "RBD crossing paths $corner $delay"
  report_checks -path_delay $delay -corner $corner -through $top_nets \
    -group_path_count 20 -endpoint_path_count 1 -format summary
  puts "RBD crossing end"
}

puts "RBD figure worst_path"
report_checks -path_delay max -corner slow -through $top_nets -fields {fanout}
puts "RBD done"
