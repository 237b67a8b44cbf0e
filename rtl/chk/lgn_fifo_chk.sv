// Assertions of the flop-based FIFO.
module lgn_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  a_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0));

  a_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready_o == (count_o != COUNT_W'(DEPTH)));

  // HEAD HELD UNTIL POPPED
  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && out_data_o == $past(
      out_data_o
  ));

endmodule

bind lgn_fifo lgn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lgn_fifo_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);
