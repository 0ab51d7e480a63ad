# Open nets by the router's wiring check

# Count the nets that laypnr's check_wiring finds open. It lists each fault as KIND NET LAYER (X, Y)
# and ends with a DRT-9905 total, which a line of its run time can follow. Dead ends, rings and joints
# are listed but not counted. A line of another form, or a total that differs from the listing or the
# return value, stops the report.
proc open_net_count {} {
  utl::redirectStringBegin
  set status [catch {check_wiring -verbose} faults]
  set text [utl::redirectStringEnd]
  if {$status} {
    error "check_wiring failed: $faults"
  }

  # Read every fault line and the total
  set listed 0
  set total ""
  set open_nets [dict create]
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^([A-Za-z]+) (\S+) (\S+) \(-?[0-9.]+, -?[0-9.]+\)$} $line -> kind net layer]} {
      incr listed
      if {$kind eq "Open"} {
        dict set open_nets $net 1
      }
    } elseif {$total eq "" && [regexp {^\[INFO DRT-9905\] check_wiring: ([0-9]+) faults?\.$} $line -> total]} {
      continue
    } elseif {[regexp {^\[INFO LPN-0001\] check_wiring: } $line]} {
      continue
    } else {
      error "check_wiring printed a line that the report cannot read: $line"
    }
  }

  # Compare the listing with the total and the return value
  if {$total eq "" || ![string is integer -strict $faults] || $total != $faults || $listed != $faults} {
    error "check_wiring listed $listed faults, gave the total '$total' and returned '$faults'"
  }
  return [dict size $open_nets]
}
