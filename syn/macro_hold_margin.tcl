# Hold repair margin at the RAM macros

# Raise the hold uncertainty at every macro clock pin by the margin, so that the repair after global
# routing leaves these pins that much more slack than HOLD_SLACK_MARGIN. A pin's uncertainty takes the
# place of the clock's, so the clock's own value is read from the constraints that this stage loaded.
set macro_hold_margin $::env(MACRO_HOLD_REPAIR_MARGIN)
if {$macro_hold_margin > 0} {
  set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
  if {[llength $macros] > 0} {
    set constraints [open $::env(RESULTS_DIR)/4_cts.sdc r]
    set clock_uncertainty ""
    foreach line [split [read $constraints] "\n"] {
      if {[regexp {^set_clock_uncertainty ([0-9.]+) clk$} $line -> value]} {
        set clock_uncertainty $value
      }
    }
    close $constraints
    if {$clock_uncertainty eq ""} {
      error "macro hold margin: no uncertainty of clk in 4_cts.sdc"
    }
    set macro_clock_pins [get_pins -of_objects $macros -filter "is_clock"]
    set_clock_uncertainty -hold [expr {$clock_uncertainty + $macro_hold_margin}] $macro_clock_pins
    puts "macro hold margin: [llength $macro_clock_pins] clock pins of [llength $macros] macros\
      repaired with $macro_hold_margin ps more hold uncertainty"
  }
}
