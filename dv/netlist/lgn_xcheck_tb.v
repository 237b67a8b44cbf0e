// Netlist bench that starts from unknown state and checks the outputs after reset.
`timescale 1ns / 1ps

module lgn_xcheck_tb;
  parameter RESET_CYCLES = 8;
  parameter CHECK_CYCLES = 64;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b0;
  integer cycle;
  integer control_errors;
  integer data_unknown;

  always #1.111 clk_i = ~clk_i;

  // PORTS
  // Every input is held at zero, so the design sees an idle slice side on every port.
  `include "lgn_xcheck_ports.vh"

  `LGN_DUT dut (
      `include "lgn_xcheck_connect.vh"
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // RESET AND CHECK
  initial begin
    control_errors = 0;
    repeat (RESET_CYCLES) @(posedge clk_i);
    @(negedge clk_i) rst_ni = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk_i);
      data_unknown = 0;
      `include "lgn_xcheck_check.vh"
    end
    $display("control outputs with unknown bits: %0d, data outputs unknown in the last cycle: %0d",
             control_errors, data_unknown);
    if (control_errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
