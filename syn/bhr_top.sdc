# Bharal-RTU timing constraints (ASAP7 units: picoseconds)

set clock_period 2500
set uncertainty 50
set io_max [expr {$clock_period * 0.6}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $uncertainty [get_clocks clk]

# Take the unit settings from the environment, which the layout flow's configuration sets
set unit_budgets [expr {[info exists ::env(SDC_UNIT)] && $::env(SDC_UNIT) eq "1"}]
set top_input_names {}
if {[info exists ::env(SDC_TOP_INPUTS)]} {
  set top_input_names $::env(SDC_TOP_INPUTS)
}
set feed_through 250
if {[info exists ::env(SDC_FEED_THROUGH)]} {
  set feed_through $::env(SDC_FEED_THROUGH)
}

# Port budgets of the top: logic outside the block takes 60% of the cycle, so a port path keeps 40%.
# A unit may have no reset port (the FP32 library).
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Time rst_n as arriving a fifth into the cycle, because it reaches the outputs through the gates that
# hold the port controls low in reset. The data inputs' arrival would leave those paths -550 ps at the top.
if {[llength $reset_port] > 0} {
  set_input_delay -max [expr {$clock_period * 0.2}] -clock clk $reset_port
  set_input_delay -min $io_min -clock clk $reset_port
}

# Unit budgets: an output leaves its register within 950 ps, an input from another unit arrives at
# 1,000 ps, and an input that is a port of the top keeps the top's budget
if {$unit_budgets} {
  set unit_output_max [expr {$clock_period - 950}]
  set unit_input_max 1000
  set top_ports {}
  if {[llength $top_input_names] > 0} {
    set top_ports [get_ports -quiet $top_input_names]
  }

  # Stop on a top input name that matches no port, which would otherwise get the looser unit budget
  foreach name $top_input_names {
    if {[llength [get_ports -quiet $name]] == 0} {
      error "no port matches the top input $name"
    }
  }
  set unit_inputs [delete_from_list $data_inputs $top_ports]
  set top_inputs [delete_from_list $data_inputs $unit_inputs]
  set_output_delay -max $unit_output_max -clock clk [all_outputs]
  if {[llength $unit_inputs] > 0} {
    set_input_delay -max $unit_input_max -clock clk $unit_inputs
  }

  # A feed-through from an input to an output gets 250 ps inside the unit (200 ps in the scheduler),
  # because the units on either side of it keep the rest of the cycle. The limit counts the input and
  # output delays and the uncertainty, which the timer adds to the path.
  set feed_limit [expr {$unit_input_max + $feed_through + $unit_output_max + $uncertainty}]
  set top_feed_limit [expr {$io_max + $feed_through + $unit_output_max + $uncertainty}]

  # In layout, every port is timed from the clock's arrival at a register of this unit (-reference_pin)
  # rather than from the clock port. The register at the far end of a port, in another unit or in the
  # shader core that shares the clock, sits on the same balanced clock tree, so its clock arrives after
  # about the same insertion delay. Timed from the clock port, a register to output path would pay the
  # whole insertion delay out of its 950 ps, an input to register path would gain it, and every input
  # would need hold buffers for the whole tree. The same holds for a unit's rst_n, which the top's reset
  # register drives. Only layout sets SDC_FROM_TREE, because synthesis times setup alone on ideal
  # clocks, where both references are the same edge.
  set clock_pins [all_registers -clock_pins]
  set from_tree [expr {[info exists ::env(SDC_FROM_TREE)] && $::env(SDC_FROM_TREE) eq "1"
    && [llength $clock_pins] > 0}]
  if {$from_tree} {
    set tree_pin [lindex $clock_pins 0]
    set_output_delay -max $unit_output_max -clock clk -reference_pin $tree_pin [all_outputs]
    set_output_delay -min $io_min -clock clk -reference_pin $tree_pin [all_outputs]
    if {[llength $unit_inputs] > 0} {
      set_input_delay -max $unit_input_max -clock clk -reference_pin $tree_pin $unit_inputs
    }
    if {[llength $top_inputs] > 0} {
      set_input_delay -max $io_max -clock clk -reference_pin $tree_pin $top_inputs
    }
    if {[llength $data_inputs] > 0} {
      set_input_delay -min $io_min -clock clk -reference_pin $tree_pin $data_inputs
    }
    if {[llength $reset_port] > 0} {
      set_input_delay -max [expr {$clock_period * 0.2}] -clock clk -reference_pin $tree_pin $reset_port
      set_input_delay -min $io_min -clock clk -reference_pin $tree_pin $reset_port
    }

    # The timer adds the reference pin's clock arrival to an input's arrival but not to the limit of
    # set_max_delay, so a feed-through timed from the tree would lose the insertion delay (about
    # 400 ps) from its 250 ps. Time the feed-throughs for setup instead from a virtual clock of the
    # same period without a tree (clk_ports), with the same maximum port delays, and keep the paths of
    # each clock apart. The virtual clock gets maximum delays alone, so the hold of a feed-through is
    # checked on the tree-timed ports, as that of every other port.
    if {[llength $data_inputs] > 0} {
      create_clock -name clk_ports -period $clock_period
      set_clock_uncertainty $uncertainty [get_clocks clk_ports]
      if {[llength $unit_inputs] > 0} {
        set_input_delay -add_delay -max $unit_input_max -clock clk_ports $unit_inputs
      }
      if {[llength $top_inputs] > 0} {
        set_input_delay -add_delay -max $io_max -clock clk_ports $top_inputs
      }
      set_output_delay -add_delay -max $unit_output_max -clock clk_ports [all_outputs]
      set_false_path -from [get_clocks clk] -to [get_clocks clk_ports]
      set_false_path -from [get_clocks clk_ports] -to [get_clocks clk]
      set_false_path -setup -from [get_clocks clk] -through $data_inputs -to [all_outputs]
    }
  }

  # Each feed-through's limit, which applies to the launch of clk_ports where it exists
  if {[llength $unit_inputs] > 0} {
    set_max_delay -from $unit_inputs -to [all_outputs] $feed_limit
  }
  if {[llength $top_inputs] > 0} {
    set_max_delay -from $top_inputs -to [all_outputs] $top_feed_limit
  }
}
