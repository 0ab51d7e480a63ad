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

# Count the nets with an open in the router's own wiring check, which also sees a partly routed net
source [file join [file dirname [file normalize [info script]]] .. tools route_opens.tcl]
puts $report_file "open nets [open_net_count]"

# Count the gaps in the constraints that check_setup finds, one check at a time. Each gap is a
# "Warning: There is (are) N ..." line followed by its N pins or ports. Information lines are passed
# over, and any other line stops the report. The listing is kept in 6_check_setup.rpt.
proc constraint_gap_count {check listing} {
  sta::redirect_string_begin
  set status [catch {check_setup -verbose $check} clean]
  set text [sta::redirect_string_end]
  if {$status} {
    error "check_setup $check failed: $clean"
  }
  puts $listing "check_setup $check"
  puts -nonewline $listing $text

  set stated 0
  set listed 0
  foreach line [split $text "\n"] {
    if {[string trim $line] eq "" || [regexp {^\[INFO [A-Z]+-[0-9]+\] } $line]} {
      continue
    }
    if {[regexp {^Warning: There (is|are) ([0-9]+) [^ ].*\.$} $line -> verb count]} {
      incr stated $count
    } elseif {[regexp {^  \S} $line] && $stated > $listed} {
      incr listed
    } else {
      error "check_setup $check printed a line that the report cannot read: $line"
    }
  }

  # Take the listing as the count only where it agrees with the warnings and the return value
  if {$listed != $stated || $clean ne [expr {$stated == 0}]} {
    error "check_setup $check stated $stated gaps, listed $listed and returned '$clean'"
  }
  return $stated
}

set listing [open $::env(REPORTS_DIR)/6_check_setup.rpt w]
puts $report_file "unclocked register pins [constraint_gap_count -no_clock $listing]"
puts $report_file "unconstrained endpoints [constraint_gap_count -unconstrained_endpoints $listing]"
puts $report_file "inputs without delay [constraint_gap_count -no_input_delay $listing]"
puts $report_file "outputs without delay [constraint_gap_count -no_output_delay $listing]"
close $listing
close $report_file

# Write the worst paths of each check at its corner
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_setup_WC.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_hold_BC.rpt
