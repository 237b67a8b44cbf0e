set clk_period 2222.0 ;# ps, the unit of the ASAP7 libraries

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup [expr 0.05 * $clk_period] [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# INPUT AND OUTPUT BUDGETS
# Each group takes a fraction of the period for the logic and wire outside the slice.
# The minimum delays model a flop on the other side with only a short wire to it.
proc lgn_budget { inputs outputs max_fraction min_fraction } {
  global clk_period
  if { [llength $inputs] > 0 } {
    set_input_delay -clock clk -max [expr $max_fraction * $clk_period] $inputs
    set_input_delay -clock clk -min [expr $min_fraction * $clk_period] $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -clock clk -max [expr $max_fraction * $clk_period] $outputs
    set_output_delay -clock clk -min [expr $min_fraction * $clk_period] $outputs
  }
}

# The distributor sits in the middle of the die, so its wires to a slice are long.
lgn_budget [get_ports {dist_slice_*}] [get_ports {slice_dist_*}] 0.30 0.05

# The AXI4 master meets a registered memory-side interconnect next to the slice.
lgn_budget [get_ports {mem_slice_*}] [get_ports {slice_mem_*}] 0.25 0.05

# The register block drives configuration from flops and samples events into flops.
lgn_budget [get_ports {regs_slice_*}] [get_ports {slice_regs_*}] 0.30 0.05

# RESET
# The slice reset is the synchronized reset from the top level, which is as far away as the
# distributor. Its release is timed at every flop as recovery and removal, with no exception.
# It is judged on the buffered run, because before placement rst_ni is one net to every
# reset pin of the slice.
lgn_budget [get_ports rst_ni] {} 0.30 0.05
