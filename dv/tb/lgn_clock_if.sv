interface lgn_clock_if (
    input logic clk_i
);
  logic rst_n;
endinterface
