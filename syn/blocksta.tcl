# Block timing across the unit layouts

set begin [clock seconds]
set failures {}

# Print a step with its time and peak memory
proc progress {message} {
  set peak 0
  set status [open /proc/self/status]
  foreach line [split [read $status] "\n"] {
    regexp {^VmHWM:\s+(\d+)} $line -> peak
  }
  close $status
  puts [format "blocksta: %s (%d s, %.0f MB peak)" $message [expr {[clock seconds] - $::begin}] [expr {$peak / 1024.0}]]
}

# Read the port declarations of one module, up to its first cell
proc port_list {file module} {
  set ports {}
  set inside 0
  set handle [open $file]
  while {[gets $handle line] >= 0} {
    if {!$inside} {
      set inside [regexp "^\\s*module\\s+\\\\?$module\[\\s(\]" $line]
      continue
    }
    if {[regexp {^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?\\?([^\s;]+)\s*;} $line -> direction range name]} {
      lappend ports [string trim "$direction $range$name"]
    } elseif {[regexp {^\s*endmodule} $line] || [regexp {^\s*[A-Za-z_]\w*\s+\\?\S+\s*\(} $line]} {
      break
    }
  }
  close $handle
  return [lsort $ports]
}

# Name the unit instance, glue or port that holds a pin
proc owner {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return ports
  }
  set top [string range $name 0 [expr {$slash - 1}]]
  if {[info exists ::unit_of($top)]} {
    return $top
  }
  return glue
}

# Sort the units into those with a layout and those without
set stub_dir $::env(ODR_STUB_DIR)
set laid_out {}
set missing {}
set differing {}
foreach {unit module base} $::env(ODR_LAYOUTS) {
  set module_of($unit) $module
  set base_of($unit) $base
  set stub $stub_dir/$module.v
  if {![file exists $stub]} {
    error "blocksta: black box $stub missing"
  }
  if {![file exists $base/6_final.v] || ![file exists $base/6_final.spef]} {
    lappend missing $unit
    continue
  }

  # Check the routed netlist's ports against the black box
  set routed [port_list $base/6_final.v $module]
  set boxed [port_list $stub $module]
  if {![llength $boxed]} {
    error "blocksta: no ports read from $stub"
  }
  if {$routed ne $boxed} {
    set extra {}
    foreach port $routed {
      if {$port ni $boxed} {
        lappend extra $port
      }
    }
    set lacking {}
    foreach port $boxed {
      if {$port ni $routed} {
        lappend lacking $port
      }
    }
    puts "blocksta: $unit ports differ from the glue, layout has [lrange $extra 0 4], glue has [lrange $lacking 0 4]"
    lappend differing $unit
    continue
  }
  lappend laid_out $unit
}
set boxed_units [concat $missing $differing]
puts "blocksta: [llength $laid_out] of [expr {[llength $laid_out] + [llength $boxed_units]}] units have a layout: [join $laid_out {, }]"
puts "blocksta: [llength $boxed_units] units are timed as empty black boxes"

# Read both corners, with the RAM macros
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
progress "liberty read"

# Read the glue, the routed units and the empty black boxes, and link the block
read_verilog $::env(ODR_GLUE)
foreach unit $laid_out {
  read_verilog $base_of($unit)/6_final.v
}
foreach unit $boxed_units {
  read_verilog $stub_dir/$module_of($unit).v
}
link_design odr_top
progress "block linked"

# List the unit instances of the glue
foreach {unit module base} $::env(ODR_LAYOUTS) {
  set unit_by_module($module) $unit
}
set instances {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {[info exists unit_by_module($module)]} {
    set name [get_full_name $cell]
    set unit_of($name) $unit_by_module($module)
    lappend instances $name
  }
}
puts "blocksta: [llength $instances] unit instances in the glue"

# Time the reset, which the top constraints leave out before placement, because each layout
# buffers its own reset tree from its port
set handle [open $::env(SDC_FILE)]
set constraints [read $handle]
close $handle
set reset_rule "set_false_path -from \[get_ports rst_n\]"
if {[string first $reset_rule $constraints] < 0} {
  error "blocksta: no reset false path in $::env(SDC_FILE)"
}
set handle [open $::env(ODR_BLOCK_SDC) w]
puts $handle [string map [list $reset_rule ""] $constraints]
close $handle
read_sdc $::env(ODR_BLOCK_SDC)
set_propagated_clock [all_clocks]

# Escape a name for SPEF, leaving the bus index of a port
proc spef_name {name {bus 0}} {
  set index {}
  if {$bus} {
    regexp {^(.*)(\[\d+\])$} $name -> name index
  }
  return "[regsub -all {[^A-Za-z0-9_]} $name {\\&}]$index"
}

# Name a pin as a SPEF node
proc spef_node {pin} {
  set name [get_full_name $pin]
  set slash [string last / $name]
  if {$slash < 0} {
    return [spef_name $name 1]
  }
  return "[spef_name [string range $name 0 [expr {$slash - 1}]]]:[spef_name [string range $name [expr {$slash + 1}] end] 1]"
}

# Join the pins of every top net that reaches a routed instance with 1 mOhm resistors. OpenSTA adds
# each unit's piece of such a net to the top net, and the piece is timed from the driver only if a
# resistor reaches its port node. The top is not placed, so nothing else is added.
set routed_instances {}
set routed_cells {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[info exists unit_of($name)] && $unit_of($name) in $laid_out} {
    lappend routed_instances $name
    lappend routed_cells $cell
  }
}

# Skip unit pins that the glue leaves unconnected, for which OpenSTA gives a NULL net
set unconnected 0
foreach cell $routed_cells {
  foreach pin [get_pins -of_objects $cell] {
    foreach net [get_nets -of_objects $pin] {
      if {$net eq "NULL"} {
        incr unconnected
        continue
      }
      set top_nets_by_name([get_full_name $net]) $net
    }
  }
}
puts "blocksta: $unconnected pins of the routed instances are unconnected in the glue"
set spef [file rootname $::env(ODR_BLOCK_SDC)].spef
set handle [open $spef w]
puts $handle "*SPEF \"ieee 1481-1999\"\n*DESIGN \"odr_top\"\n*DATE \"\"\n*VENDOR \"\"\n*PROGRAM \"blocksta\""
puts $handle "*VERSION \"\"\n*DESIGN_FLOW \"PIN_CAP NONE\"\n*DIVIDER /\n*DELIMITER :\n*BUS_DELIMITER \[\]"
puts $handle "*T_UNIT 1 NS\n*C_UNIT 1 PF\n*R_UNIT 1 OHM\n*L_UNIT 1 HENRY\n"
set joined 0
foreach name [lsort [array names top_nets_by_name]] {
  set net $top_nets_by_name($name)
  set driver {}
  set others {}
  foreach port [get_ports -quiet -of_objects $net] {
    set direction [get_property $port direction]
    if {$direction eq "input"} {
      set driver [spef_name [get_full_name $port] 1]
    } else {
      lappend others [spef_name [get_full_name $port] 1]
    }
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "output" && $driver eq {}} {
      set driver [spef_node $pin]
    } else {
      lappend others [spef_node $pin]
    }
  }
  if {$driver eq {} || ![llength $others]} {
    continue
  }
  puts $handle "*D_NET [spef_name $name 1] 0\n*RES"
  set count 0
  foreach node $others {
    puts $handle "[incr count] $driver $node 0.001"
  }
  puts $handle "*END\n"
  incr joined
}
close $handle
read_spef $spef
progress "$joined top nets joined"

# Read the parasitics of each routed instance
foreach instance $routed_instances {
  read_spef -path $instance $base_of($unit_of($instance))/6_final.spef
}
progress "parasitics read for [llength $routed_instances] instances"
puts "blocksta: wires of the glue and between units have no parasitics, because the top is not placed"
puts "blocksta: the routed pieces of each net between units are joined at the unit ports"

# Count endpoints per pair of instances
proc note_pairs {ends} {
  foreach end $ends {
    set from [owner [get_property $end startpoint]]
    set to [owner [get_property $end endpoint]]
    set slack [get_property $end slack]
    if {$from eq $to} {
      if {$slack < 0} {
        incr ::inside_failing
        if {$slack < $::inside_slack} {
          set ::inside_slack $slack
          set ::inside_owner $from
        }
      }
      continue
    }
    set key [list $from $to]
    set endpoint [get_full_name [get_property $end endpoint]]
    if {![info exists ::pair_worst($key)]} {
      set ::pair_ends($key) {}
    }
    if {![info exists ::pair_worst($key)] || $slack < [lindex $::pair_worst($key) 0]} {
      set ::pair_worst($key) [list $slack [get_full_name [get_property $end startpoint]] $endpoint]
    }

    # Keep the worst slack of each endpoint once, as both searches can find it
    if {![dict exists $::pair_ends($key) $endpoint] || $slack < [dict get $::pair_ends($key) $endpoint]} {
      dict set ::pair_ends($key) $endpoint $slack
    }
  }
}

# Take every pin on the boundary of a routed instance, so that the paths between instances are
# found even where a path inside the endpoint's own unit is worse
set boundary {}
foreach cell $routed_cells {
  lappend boundary {*}[get_pins -of_objects $cell]
}
puts "blocksta: [llength $boundary] boundary pins on the routed instances"

# Report each check at each corner
set pair_count 10
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1]
    if {![llength $ends]} {
      error "blocksta: no $check path at $corner"
    }
    set worst [lindex $ends 0]
    set failing 0
    foreach end $ends {
      set slack [get_property $end slack]
      if {$slack < [get_property $worst slack]} {
        set worst $end
      }
      if {$slack < 0} {
        incr failing
      }
    }
    puts [format "blocksta: %s %s worst slack %.1f ps, %d of %d endpoints failing, from %s to %s" \
      $corner $check [get_property $worst slack] $failing [llength $ends] \
      [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
    if {$failing} {
      lappend failures "$failing $check endpoints at $corner"
    }

    array unset ::pair_worst
    array unset ::pair_ends
    set ::inside_failing 0
    set ::inside_slack 0
    set ::inside_owner {}
    note_pairs $ends
    if {$::inside_failing} {
      puts [format "blocksta: %s %s %d failing endpoints on paths inside one instance, worst %.1f ps in %s" \
        $corner $check $::inside_failing $::inside_slack $::inside_owner]
    }

    # Add the paths through routed boundaries
    if {[llength $boundary]} {
      note_pairs [find_timing_paths -path_delay $delay -scenes $corner -through $boundary \
        -group_path_count 1000000 -endpoint_path_count 1]
    }
    set pairs [lsort -real -index 1 [lmap key [array names ::pair_worst] {
      list $key [lindex $::pair_worst($key) 0]
    }]]
    puts "blocksta: $corner $check worst paths between instances, glue and block ports, [llength $pairs] pairs"
    foreach pair [lrange $pairs 0 [expr {$pair_count - 1}]] {
      lassign $pair key slack
      lassign $::pair_worst($key) slack startpoint endpoint
      set failing 0
      dict for {name end_slack} $::pair_ends($key) {
        if {$end_slack < 0} {
          incr failing
        }
      }
      puts [format "blocksta:   %s -> %s %.1f ps, %d endpoints, %d failing, worst from %s to %s" \
        [lindex $key 0] [lindex $key 1] $slack [dict size $::pair_ends($key)] $failing \
        $startpoint $endpoint]
    }
    progress "$corner $check reported"
  }
}

if {[llength $differing]} {
  lappend failures "ports differ on [join $differing {, }]"
}
if {[llength $missing]} {
  puts "blocksta: units without a layout: [join $missing {, }]"
  lappend failures "[llength $missing] units without a layout"
}
progress "done"
if {[llength $failures]} {
  puts "blocksta: FAIL, [join $failures {, }]"
  exit 1
}
puts "blocksta: PASS"
