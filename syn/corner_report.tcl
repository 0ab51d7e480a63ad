# Corner and routing report of the final layout

set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Write setup and hold at both corners
puts $report_file "setup wns WC [format %.2f [worst_slack -max -corner WC]]"
puts $report_file "setup tns WC [format %.2f [total_negative_slack -max -corner WC]]"
puts $report_file "hold wns BC [format %.2f [worst_slack -min -corner BC]]"
puts $report_file "hold tns BC [format %.2f [total_negative_slack -min -corner BC]]"
puts $report_file "hold wns WC [format %.2f [worst_slack -min -corner WC]]"
puts $report_file "setup wns BC [format %.2f [worst_slack -max -corner BC]]"

# Count the signal nets with more than one pin that have no routed wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "signal nets $signal_nets"
puts $report_file "unrouted nets $unrouted"
close $report_file

# Write the worst paths of each check at its corner
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_setup_WC.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_hold_BC.rpt
