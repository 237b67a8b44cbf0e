set clk_period 2222.0 ;# ps, the unit of the ASAP7 libraries

create_clock -name clk -period $clk_period [get_ports clk_i]

# CLOCK ON THE OTHER SIDE OF THE PORTS
# The flops beyond a unit's ports hang on the slice's own clock tree, which reaches them
# about as late as this unit's tree reaches its flops. A unit with a large die, whose tree
# is far from ideal, gives that insertion delay in LGN_CLOCK_INSERTION. The port budgets
# are then counted from a virtual clock that arrives that late, and the unit's clock takes
# the same delay as its ideal latency until its tree is built.
set insertion [expr {[info exists ::env(LGN_CLOCK_INSERTION)] && $::env(LGN_CLOCK_INSERTION) != "" ? $::env(LGN_CLOCK_INSERTION) : 0.0}]
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $insertion [get_clocks clk_ports]
set_clock_latency $insertion [get_clocks clk]

set_clock_uncertainty -setup [expr 0.05 * $clk_period] [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 20.0 [get_clocks {clk clk_ports}]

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
    set_${direction}_delay -clock clk_ports -max [expr $max_fraction * $clk_period] $ports
    set_${direction}_delay -clock clk_ports -min [expr $min_fraction * $clk_period] $ports
  }
}

lgn_budget [all_inputs -no_clocks] input 0.30 0.05
lgn_budget [all_outputs] output 0.30 0.05
lgn_budget [get_ports -quiet {mem_*}] input 0.25 0.05
lgn_budget [get_ports -quiet {*_mem_*}] output 0.25 0.05

# RESET
# A unit's rst_ni is the slice's synchronized reset and takes the input budget of every port,
# so its release is timed at every flop as recovery and removal. No exception is set.
