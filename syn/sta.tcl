# Post-synthesis timing of one unit at one corner
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

report_checks -path_delay max -group_path_count 1 -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
puts "setup_wns [sta::worst_slack_cmd max]"
puts "hold_wns [sta::worst_slack_cmd min]"
