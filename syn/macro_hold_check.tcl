# Hold check at the RAM macros

# Take the repair margin off the macro clock pins, so that the final reports check hold with the
# uncertainty of the constraints
if {$::env(MACRO_HOLD_REPAIR_MARGIN) > 0} {
  set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
  if {[llength $macros] > 0} {
    set macro_clock_pins [get_pins -of_objects $macros -filter "is_clock"]
    unset_clock_uncertainty -hold $macro_clock_pins
    puts "macro hold margin: taken off [llength $macro_clock_pins] clock pins for the final reports"
  }
}
