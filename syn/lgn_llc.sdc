set clk_period 2222.0 ;# ps, the unit of the ASAP7 libraries

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup [expr 0.05 * $clk_period] [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# INPUT AND OUTPUT BUDGETS
# Each group takes a fraction of the period for the logic and wire outside the LLC.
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

# Requester ports cross from the cores' interconnect, which registers them at its edge
# and spends 30% of the period on the wire to the LLC.
lgn_budget [get_ports {port_llc_*}] [get_ports {llc_port_*}] 0.30 0.05

# The AXI4 masters meet a registered memory-side interconnect next to each slice.
lgn_budget [get_ports {mem_llc_*}] [get_ports {llc_mem_*}] 0.25 0.05

# APB4 comes from a peripheral bridge whose address decode leaves less of the cycle.
lgn_budget [get_ports {apb_llc_*}] [get_ports {llc_apb_*}] 0.40 0.05

# Interrupts go to a synchronizing flop in the interrupt controller.
lgn_budget {} [get_ports {llc_irq_*}] 0.20 0.05

# RESET
# The reset input is asynchronous and reaches only the synchronizer u_rst_sync, so its
# assertion is a false path. The release from the synchronizer's output flop is timed as
# recovery and removal at the reset pin of every flop of the slices and the top logic.
# It is judged on the buffered runs, because before placement the synchronizer's output
# is one net to every reset pin of the design. After buffering it drives the reset input
# buffers of the eight slices, u_dist and u_regs, and a tree inside each of them.
set_false_path -from [get_ports rst_ni]
