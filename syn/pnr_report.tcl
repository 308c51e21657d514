# Reads a routed unit and prints the figures of its layout table row, one per line
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "parasitics extracted"
} else {
  estimate_parasitics -global_routing
  puts "parasitics global_route"
}

# CELLS AND AREA
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match "*TAP*" [$master getName]] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
}
puts "cells $cells"
puts "macros $macros"
report_design_area

# TIMING PER CORNER
proc worst_slack {corner min_max} {
  set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack] 0]
  if {$path eq ""} {
    return none
  }
  return [sta::format_time [$path slack] 1]
}

foreach corner $::env(CORNERS) {
  puts "setup $corner [worst_slack $corner max]"
  puts "hold $corner [worst_slack $corner min]"
}

# ROUTING
# A signal net with two or more pins and no wire was left unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "routed_nets [expr {$nets - $unrouted}]"
puts "unrouted_nets $unrouted"

# THROUGH PATHS
# The worst path from an input port to each output port that has one, a path that the
# neighbouring units share with this one
set inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_dsp pclk}} {
    lappend inputs $port
  }
}
foreach corner $::env(CORNERS) {
  set count 0
  foreach path_end [find_timing_paths -from $inputs -to [all_outputs] -path_delay max \
                      -corner $corner -group_path_count 1000000 -endpoint_path_count 1 \
                      -sort_by_slack] {
    set start [lindex [[$path_end path] pins] end]
    puts "through $corner [get_full_name $start] [get_full_name [$path_end pin]]\
      [sta::format_time [$path_end slack] 1]"
    incr count
  }
  puts "through_paths $corner $count"
}
