# Synthesis of one unit or build

# Read the options, each a name and a value
set options [dict create param {} define {} lib {} dont_use {} threads 1 tech_lef {} lef {} rc {} \
  memory_max_bits 4096 stages {}]
foreach {name value} $argv {
  set key [string trimleft $name -]
  if {$key in {param define lib dont_use}} {
    dict lappend options $key $value
  } else {
    dict set options $key $value
  }
}
foreach key {top f sdc out} {
  if {![dict exists $options $key]} {
    puts stderr "synth: -$key is missing"
    exit 2
  }
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# Expand a file list into sources and defines
proc read_list {path} {
  set sources {}
  set defines {}
  set channel [open $path]
  set words [regsub -all -line {//.*$} [read $channel] {}]
  close $channel
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [read_list [lindex $words $index]] more_sources more_defines
      lappend sources {*}$more_sources
      lappend defines {*}$more_defines
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match *.vlt $word]} {
      puts "synth $::top: passing over the lint waiver file $word"
    } elseif {[regexp {\.(sv|svh|v)$} $word]} {
      lappend sources $word
    } else {
      error "synth: $path: cannot read the word $word"
    }
  }
  return [list $sources $defines]
}

# Read a report
proc read_report {file} {
  set channel [open $file]
  set text [read $channel]
  close $channel
  return $text
}

# Take the worst slack of a report, or none
proc report_slack {file} {
  if {[regexp {slack (-?[0-9.]+)} [read_report $file] -> slack]} {
    return [format %.0f $slack]
  }
  return none
}

# Take the worst slack of the estimate's register-to-register paths, or none
proc estimate_slack {file} {
  set worst none
  foreach {-> start end slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)$} [read_report $file]] {
    if {[string match */* $start] && [string match */* $end]
        && ($worst eq "none" || $slack < $worst)} {
      set worst $slack
    }
  }
  return [expr {$worst eq "none" ? $worst : [format %.0f $worst]}]
}

# Read the libraries and wires
set_thread_count [dict get $options threads]
puts "synth $top: reading the libraries"
read_liberty [dict get $options lib]
if {[dict get $options dont_use] ne {}} {
  set_dont_use [dict get $options dont_use]
}
if {[dict get $options tech_lef] ne {}} {
  read_lef -tech [dict get $options tech_lef]
}
if {[dict get $options lef] ne {}} {
  read_lef -library [dict get $options lef]
}
if {[dict get $options rc] ne {}} {
  flow_source [dict get $options rc]
}

# Read the sources and constraints
set_memory_limit [dict get $options memory_max_bits]
puts "synth $top: reading [dict get $options f]"
lassign [read_list [dict get $options f]] sources defines
set rtl_options [list -top $top]
foreach define [concat $defines [dict get $options define]] {
  lappend rtl_options -define $define
}
foreach param [dict get $options param] {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options $sources
link_design $top
read_sdc [dict get $options sdc]

# Build the netlist
puts "synth $top: synthesizing"
if {[dict get $options stages] ne {}} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}
write_netlist $out/$top.v
report_results

# Report cells, memories and paths
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 200 -slack_max 0 > $out/failing.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/failing_ends.rpt
set starts [all_registers -clock_pins]
set ends [all_registers -data_pins]
report_checks -from $starts -to $ends -path_count 200 -slack_max 0 > $out/internal.rpt
report_checks -from $starts -to $ends -path_count 1000000 -slack_max 0 -format end \
  > $out/internal_ends.rpt
report_checks -from $starts -to $ends -format end > $out/internal_worst.rpt

# Write the summary line
set cells [get_cells *]
set area 0.0
set macros 0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set failing [regexp -all -line {^Endpoint } [read_report $out/failing_ends.rpt]]
set failing_internal [regexp -all -line {^Endpoint } [read_report $out/internal_ends.rpt]]
set summary [open $out/summary.txt w]
puts $summary [format "%s %d %d %d %.0f %s %s %s %d %d" $top [llength $cells] \
  [expr {[llength [all_registers -cells]] - $macros}] $macros $area \
  [estimate_slack $out/estimate.rpt] [format %.0f [worst_slack -max]] \
  [report_slack $out/internal_worst.rpt] $failing $failing_internal]
close $summary
puts "synth $top: done, reports in $out"
