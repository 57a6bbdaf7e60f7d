# Layout figures of one unit at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics of the routed design
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "pnr: no parasitics in $spef"
  exit 1
}
read_spef $spef

# Report setup and hold at each corner, one slack per path group
foreach corner $::env(CORNERS) {
  puts "pnr: setup $corner"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 1
  puts "pnr: hold $corner"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 1
}

# Count signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr: unrouted nets $unrouted"

# Count cells, leaving out fill, tap and end cells
set cells 0
foreach inst [$block getInsts] {
  if {![string match {CORE_SPACER} [[$inst getMaster] getType]] &&
      ![string match {CORE_WELLTAP} [[$inst getMaster] getType]] &&
      ![string match {ENDCAP*} [[$inst getMaster] getType]]} {
    incr cells
  }
}
puts "pnr: cells $cells"
puts "pnr: area"
report_design_area
