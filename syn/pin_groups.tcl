# Pin groups of the feed-throughs

# Keep the ports of each listed feed-through in one group, so that the pin placer cannot put an input
# on one edge and the outputs it reaches on the other, which no repair brings back within the limit
set feed_through_ports [expr {[info exists ::env(FEED_THROUGH_PINS)] ? $::env(FEED_THROUGH_PINS) : ""}]
if {[llength $feed_through_ports] > 0} {
  set names {}
  foreach port [get_ports $feed_through_ports] {
    lappend names [get_full_name $port]
  }
  if {[llength $names] == 0} {
    error "pin groups: no port matches $feed_through_ports"
  }
  set_io_pin_constraint -group -order -pin_names $names
  puts "pin groups: [llength $names] ports of $feed_through_ports kept together"
}
