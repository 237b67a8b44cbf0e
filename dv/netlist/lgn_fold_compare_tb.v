// Netlist against its folded form, in lockstep under the same random inputs.
`timescale 1ns / 1ps

module lgn_fold_compare_tb;
  parameter CYCLES = 4000;
  parameter RESET_CYCLES = 8;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b0;
  integer cycle;
  integer errors = 0;

  always #1.111 clk_i = ~clk_i;

  `include "lgn_compare_ports.vh"

  `LGN_DUT model (
      `include "lgn_compare_model.vh"
      .clk_i(clk_i),
      .rst_ni(rst_ni)
  );

  `LGN_FOLDED folded (
      `include "lgn_compare_folded.vh"
      .clk_i(clk_i),
      .rst_ni(rst_ni)
  );

  // STIMULUS AND CHECK
  // Outputs are compared at the falling edge, before the inputs change. Reset is asserted
  // again for a few cycles halfway, away from the clock edges.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk_i);
      `include "lgn_compare_check.vh"
      `include "lgn_compare_drive.vh"
      rst_ni = !(cycle < RESET_CYCLES || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 3));
    end
    $display("%0d cycles compared, %0d mismatches", CYCLES, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
