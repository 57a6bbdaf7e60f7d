# Input-to-output paths of one unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# Split a port name into its bus and bit
proc port_bus {name} {
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> bus bit]} {
    return [list $bus $bit]
  }
  return [list $name {}]
}

# Write a set of bits as ranges, highest first
proc bit_ranges {bits} {
  set bits [lsort -integer -decreasing -unique $bits]
  set ranges {}
  set high [lindex $bits 0]
  set low $high
  foreach bit [lrange $bits 1 end] {
    if {$bit == $low - 1} {
      set low $bit
      continue
    }
    lappend ranges [expr {$high == $low ? $high : "$high:$low"}]
    set high $bit
    set low $bit
  }
  lappend ranges [expr {$high == $low ? $high : "$high:$low"}]
  return [join $ranges ,]
}

# Group the input ports by bus
set input_buses {}
foreach port [all_inputs -no_clocks] {
  lassign [port_bus [get_full_name $port]] bus bit
  dict lappend input_buses $bus $port
}
set outputs [all_outputs]
puts "through: $::env(DESIGN_NICKNAME), [dict size $input_buses] input buses, [llength $outputs] output bits"

# Time the worst path from each input bus to every output bit it reaches, at the slow corner.
# The delay runs from the input's external delay, so it includes the driving buffer.
set reached {}
foreach bus [dict keys $input_buses] {
  set ends [find_timing_paths -from [dict get $input_buses $bus] -to $outputs -path_delay max -scenes WC \
    -group_path_count 1000000 -endpoint_path_count 1]
  foreach end $ends {
    set points [get_property $end points]
    set delay [expr {[get_property [lindex $points end] arrival] - [get_property [lindex $points 0] arrival]}]
    set output [get_full_name [get_property [lindex $points end] pin]]
    dict update reached $output entry {
      dict lappend entry buses $bus
      if {![dict exists $entry delay] || $delay > [dict get $entry delay]} {
        dict set entry delay $delay
      }
    }
  }
}

# Gather the output bits by bus
set output_buses {}
foreach output [dict keys $reached] {
  lassign [port_bus $output] bus bit
  dict lappend output_buses $bus $output
}

# Print one line per output bus: bits reached, worst delay and the input buses
foreach bus [lsort [dict keys $output_buses]] {
  set bits {}
  set worst {}
  set sources {}
  foreach output [dict get $output_buses $bus] {
    lassign [port_bus $output] name bit
    if {$bit ne {}} {
      lappend bits $bit
    }
    set delay [dict get $reached $output delay]
    if {$worst eq {} || $delay > $worst} {
      set worst $delay
    }
    lappend sources {*}[dict get $reached $output buses]
  }
  set label [expr {[llength $bits] ? "$bus\[[bit_ranges $bits]\]" : $bus}]
  puts [format "through: %s %.1f ps from %s" $label $worst [join [lsort -unique $sources] " "]]
}
puts "through: [dict size $reached] of [llength $outputs] output bits reached from an input"
puts "through: done"
