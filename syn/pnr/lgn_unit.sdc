set clk_period 2222.0 ;# ps, the unit of the ASAP7 libraries

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup [expr 0.05 * $clk_period] [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# PORT BUDGETS
# Every port of a unit takes the budget of the slice's own ports, 30% of the period for the
# logic and wire on the other side, and the AXI4 memory side keeps its 25%. Paths that cross
# two units are not bounded by these budgets, and are timed whole in the slice netlist.
# The minimum delays model a flop on the other side with only a short wire to it.
proc lgn_budget { ports direction max_fraction min_fraction } {
  global clk_period
  if { [llength $ports] > 0 } {
    set_${direction}_delay -clock clk -max [expr $max_fraction * $clk_period] $ports
    set_${direction}_delay -clock clk -min [expr $min_fraction * $clk_period] $ports
  }
}

lgn_budget [all_inputs -no_clocks] input 0.30 0.05
lgn_budget [all_outputs] output 0.30 0.05
lgn_budget [get_ports -quiet {mem_*}] input 0.25 0.05
lgn_budget [get_ports -quiet {*_mem_*}] output 0.25 0.05

# RESET
# Recovery and removal at the asynchronous reset pins are left out because the flow builds no
# reset tree along with the clock, so only the reset's paths to data pins are timed.
set_false_path -to [get_pins -hierarchical {*/RESETN */SETN}]
