// Shipped flop models against their folded form, with the same random stimulus.
`timescale 1ns / 1ps

module lgn_fold_flop_tb;
  parameter STEPS = 20000;

  reg clk = 1'b0;
  reg resetn = 1'b1;
  reg setn = 1'b1;
  reg [`LGN_FLOPS-1:0] d = 0;
  wire [`LGN_FLOPS-1:0] q_model;
  wire [`LGN_FLOPS-1:0] q_folded;
  integer step;
  integer errors = 0;

  always #10 clk = ~clk;

  flop_cells model (.clk(clk), .d(d), .resetn(resetn), .setn(setn), .q(q_model));
  folded_flop_cells folded (.clk(clk), .d(d), .resetn(resetn), .setn(setn), .q(q_folded));

  task compare;
    if (q_model !== q_folded) begin
      errors = errors + 1;
      if (errors <= 10) $display("time %0t: model %b, folded %b", $time, q_model, q_folded);
    end
  endtask

  // STIMULUS
  // Inputs change halfway between clock edges, and the outputs are compared just before
  // and just after each edge.
  initial begin
    #5;
    for (step = 0; step < STEPS; step = step + 1) begin
      d = {$random, $random, $random};
      resetn = ($random & 7) != 0;
      setn = ($random & 7) != 0;
      #4 compare;
      #2 compare;
      #4;
    end
    $display("%0d flop outputs compared over %0d steps, %0d mismatches", `LGN_FLOPS, STEPS, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
