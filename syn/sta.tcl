# Post-synthesis timing of one netlist at one corner
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

report_checks -path_delay max -group_path_count 1 -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
report_check_types -max_slew -max_capacitance -max_fanout -violators
puts "slew_violations [sta::max_slew_violation_count]"
puts "capacitance_violations [sta::max_capacitance_violation_count]"
puts "setup_wns [format %.0f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts "hold_wns [format %.0f [expr {[sta::worst_slack_cmd min] * 1e12}]]"

# FAILING PATHS
# Logic depth counts the cell outputs on the path, less the launching register
set paths [expr {[info exists ::env(STA_PATHS)] ? $::env(STA_PATHS) : 10}]
foreach {check delay} {setup max hold min} {
  foreach path_end [find_timing_paths -path_delay $delay -group_path_count $paths \
                      -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
    # The pins run from the endpoint back to the clock port of the launching register
    set pins [[$path_end path] pins]
    set start [lindex $pins end]
    if {[$start is_top_level_port] && [get_full_name $start] in {clk_dsp pclk}} {
      set start [lindex $pins end-1]
    }
    set depth 0
    foreach pin $pins {
      if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
        incr depth
      }
    }
    if {![$start is_top_level_port]} {
      incr depth -1
    }
    puts [format "violation %s %s -> %s slack %.0f ps depth %d" $check \
            [get_full_name $start] [get_full_name [$path_end pin]] \
            [expr {[$path_end slack] * 1e12}] $depth]
  }
}
