interface lgn_axi_if
  import lgn_pkg::*;
(
    input logic clk_i
);
  logic ar_valid;
  logic ar_ready;
  lgn_axi_ax_t ar;
  logic aw_valid;
  logic aw_ready;
  lgn_axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  lgn_axi_w_t w;
  logic r_valid;
  logic r_ready;
  lgn_axi_r_t r;
  logic b_valid;
  logic b_ready;
  lgn_axi_b_t b;
endinterface
