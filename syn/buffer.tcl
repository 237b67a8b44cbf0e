foreach name {LGN_NETLISTS LGN_DESIGN LGN_SDC LGN_BUFFERED} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts "Error: $name is not set"
    exit 1
  }
}

# DESIGN
# Buffering is sized at the slow corner, where the long nets cost most.
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

foreach netlist $::env(LGN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(LGN_DESIGN)
read_sdc $::env(LGN_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)

# REPAIR
# The flow's repair_design fixes slew, capacitance and fanout with buffer trees before
# placement. Gates are not resized for timing, so the netlist keeps its logic depth.
# It leaves a net driven straight from an input port alone, so the inputs are buffered
# first, as the layout flow does before its own repair. Without that the slice's rst_ni
# stays one net to every reset pin, and the reset release is not timed through a tree.
puts "cells before repair [sta::network_leaf_instance_count]"
buffer_ports -inputs
repair_design -pre_placement
puts "cells after repair [sta::network_leaf_instance_count]"

write_verilog $::env(LGN_BUFFERED)
exit
