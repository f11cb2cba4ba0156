# ============================================================================
# top_sta.tcl : rbd_top timed from its hierarchical netlist
# ============================================================================

# As in the unit runs, the ABC buffers are removed and high-fanout nets are
# buffered by gain, with no placement and no wire parasitics. Only register
# data pins are timed, because resets are unbuffered before placement.

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
set top      $::env(RBD_TOP)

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
# Netlist
# ============================================================================

read_verilog $::env(RBD_NETLIST)
link_design $top
read_sdc $::env(RBD_SDC)

# Unit of an instance path, or the top level for rbd_top's own cells
proc unit_of_instance {name} {
  set slash [string first "/" $name]
  if {$slash < 0} {
    return $::top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc unit_of_pin {pin} {
  set name [get_full_name $pin]
  return [unit_of_instance [string range $name 0 [expr {[string last "/" $name] - 1}]]]
}

# ============================================================================
# Cells, area and macros of the netlist
# ============================================================================

set block  [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells  0
set macros [dict create]
set unit_cells [dict create]
set unit_area  [dict create]
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  set unit [unit_of_instance [$inst getName]]
  if {![dict exists $unit_cells $unit]} {
    dict set unit_cells $unit 0
    dict set unit_area  $unit 0.0
  }
  dict incr unit_cells $unit
  set area [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
  if {[string match RM_IHPSG13_* [$master getName]]} {
    dict incr macros [$master getName]
  }
}
puts "RBD figure cells $cells"
report_design_area
dict for {master count} $macros {
  puts "RBD macro $master $count"
}
puts "RBD figure macros [tcl::mathop::+ 0 {*}[dict values $macros]]"
foreach unit [lsort [dict keys $unit_cells]] {
  puts [format "RBD unit %s cells %d area %.0f" $unit [dict get $unit_cells $unit] \
    [dict get $unit_area $unit]]
}

# ============================================================================
# Buffering
# ============================================================================

remove_buffers
repair_design -pre_placement -buffer_gain 4
puts "RBD figure buffered_cells [llength [$block getInsts]]"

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
    -from $from -to $to -group_path_count 10000000 -endpoint_path_count 1 \
    -slack_max 0.0]
  # The first search can return a path that is not the worst, so the worst
  # failing path sets the figure where there is one
  set tns 0.0
  foreach path $failing {
    set slack [sta::format_time [$path slack] 4]
    set tns [expr {$tns + $slack}]
    if {$slack < $wns} {
      set wns $slack
    }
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

# A path crosses a unit boundary when it starts at a register or macro of one
# unit and ends at a register of another, or of rbd_top's own level.
set clk_of  [dict create]
set data_of [dict create]
foreach pin $reg_clk {
  dict lappend clk_of [unit_of_pin $pin] $pin
}
foreach pin $reg_data {
  dict lappend data_of [unit_of_pin $pin] $pin
}
puts "RBD figure units_with_registers [dict size $clk_of]"

set crossing_count 20
foreach {corner delay} {slow max fast min} {
  set rows {}
  dict for {unit clocks} $clk_of {
    set others {}
    dict for {other pins} $data_of {
      if {$other ne $unit} {
        lappend others {*}$pins
      }
    }
    if {[llength $others] == 0} {
      continue
    }
    foreach path [find_timing_paths -path_delay $delay -corner $corner \
      -from $clocks -to $others -group_path_count $crossing_count -endpoint_path_count 1] {
      set start [get_property $path startpoint]
      set end   [get_property $path endpoint]
      lappend rows [list [sta::format_time [$path slack] 4] [get_full_name $start] \
        [get_full_name $end]]
    }
  }
  puts "RBD crossing paths $corner $delay"
  foreach row [lrange [lsort -real -index 0 $rows] 0 [expr {$crossing_count - 1}]] {
    lassign $row slack start end
    puts [format "RBD cross %.3f %s %s" $slack $start $end]
  }
  puts "RBD crossing end"
}

# ============================================================================
# Worst paths in full
# ============================================================================

puts "RBD worst setup path"
report_checks -path_delay max -corner slow -from $reg_clk -to $reg_data -fields {fanout}
puts "RBD worst hold path"
report_checks -path_delay min -corner fast -from $reg_clk -to $reg_data -fields {fanout}
puts "RBD done"
