# Unit black boxes of the block netlist

# Give every copy of a laid-out module its plain name, as its own layout has it, and empty it.
# The copies of one module must have the same ports, because one layout stands for all of them.
set stub_dir $::env(ODR_STUB_DIR)
file mkdir $stub_dir

foreach module $::env(ODR_BLOCK_MODULES) {
  set copies [tee -q -s result.string select -list-mod "$module\$odr_top.*"]
  if {![llength $copies]} {
    error "blocksta: no instance of $module in odr_top"
  }
  blackbox {*}$copies

  # Compare the port lists of the copies
  set reference {}
  foreach copy $copies {
    set lines [split [tee -q -s result.string dump =$copy] "\n"]
    set ports [lsort [lsearch -all -inline -regexp $lines {^\s*wire .*\m(input|output|inout)\M}]]
    if {$reference eq {}} {
      set reference $ports
    } elseif {$ports ne $reference} {
      error "blocksta: $copy has other ports than [lindex $copies 0]"
    }
    if {![llength $ports]} {
      error "blocksta: $copy has no ports"
    }
  }

  # Point every instance at one module of the plain name
  yosys rename [lindex $copies 0] $module
  foreach copy $copies {
    chtype -map $copy $module
  }
  foreach copy [lrange $copies 1 end] {
    delete =$copy
  }
  puts "blocksta: $module black box for [llength $copies] instance(s)"
}

hierarchy -check -top odr_top

# Write each black box on its own, to stand in for a unit without a layout
foreach module $::env(ODR_BLOCK_MODULES) {
  select =$module
  write_verilog -blackboxes -selected $stub_dir/$module.v
  select -clear
}
