foreach name {LGN_NETLISTS LGN_DESIGN LGN_SDC LGN_BUFFERED} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts "Error: $name is not set"
    exit 1
  }
}

# The slice ports as an empty module, taken from the slice netlist
proc write_stub { netlist module stub } {
  set in [open $netlist]
  set out [open $stub w]
  set found 0
  while { [gets $in line] >= 0 } {
    if { !$found } {
      set found [regexp "^module $module\\(" $line]
      if { $found } {
        puts $out $line
        while { ![string match "*;" $line] && [gets $in line] >= 0 } {
          puts $out $line
        }
      }
    } elseif { [regexp {^\s*(input|output|inout)\M} $line] } {
      puts $out $line
    } elseif { [regexp {^endmodule} $line] } {
      break
    }
  }
  close $in
  puts $out "endmodule"
  close $out
  if { !$found } {
    puts "Error: no module $module in $netlist"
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

# The top level is buffered with every slice as an empty module. It is kept in the
# hierarchy and taken out of the written netlist, so that the buffered slice takes its place.
set stub_module ""
if { [info exists ::env(LGN_STUB_NETLIST)] && $::env(LGN_STUB_NETLIST) != "" } {
  set stub_module $::env(LGN_STUB_MODULE)
  set stub $::env(LGN_BUFFERED).stub.v
  write_stub $::env(LGN_STUB_NETLIST) $stub_module $stub
  read_verilog $stub
}
foreach netlist $::env(LGN_NETLISTS) {
  read_verilog $netlist
}
if { $stub_module != "" } {
  link_design -hier $::env(LGN_DESIGN)
} else {
  link_design $::env(LGN_DESIGN)
}
read_sdc $::env(LGN_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)

# REPAIR
# The flow's repair_design fixes slew, capacitance and fanout with buffer trees before
# placement. Gates are not resized for timing, so the netlist keeps its logic depth.
puts "cells before repair [sta::network_leaf_instance_count]"
repair_design -pre_placement
puts "cells after repair [sta::network_leaf_instance_count]"

if { $stub_module == "" } {
  write_verilog $::env(LGN_BUFFERED)
} else {
  write_verilog $::env(LGN_BUFFERED).hier.v
  # OpenROAD gives each stub instance a module of its own (lgn_slice_g_slice[1].u_slice and
  # so on). Every copy is dropped and every instance goes back to the stub's name.
  set copy "\\\\?$stub_module\\S*"
  set in [open $::env(LGN_BUFFERED).hier.v]
  set out [open $::env(LGN_BUFFERED) w]
  set skip 0
  while { [gets $in line] >= 0 } {
    if { [regexp "^module ${copy}\\s" $line] } {
      set skip 1
    }
    if { !$skip } {
      regsub "^(\\s*)${copy}(\\s+\\\\\\S+\\s+\\()" $line "\\1$stub_module\\2" line
      puts $out $line
    }
    if { $skip && [regexp {^endmodule} $line] } {
      set skip 0
    }
  }
  close $in
  close $out
  file delete $::env(LGN_BUFFERED).hier.v
}
exit
