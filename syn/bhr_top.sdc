# Bharal-RTU timing constraints (ASAP7 units: picoseconds)

set clock_period 2500
set io_max [expr {$clock_period * 0.6}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: logic outside the block takes 60% of the cycle, so a port path keeps 40%.
# The top and every unit read this file, and a unit may have no reset port (the FP32 library).
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is synchronous but unbuffered before placement, so it is timed as data that arrives a
# fifth into the cycle
if {[llength $reset_port] > 0} {
  set_input_delay -max [expr {$clock_period * 0.2}] -clock clk $reset_port
  set_input_delay -min $io_min -clock clk $reset_port
}
