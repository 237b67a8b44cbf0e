// Assertions of the one-read-one-write RAM wrapper inputs.
module lgn_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk_i,
    input logic              re_i,
    input logic [ADDR_W-1:0] raddr_i,
    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i
);
  a_enables_known :
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}));

  a_read_known :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < DEPTH);

  a_write_known :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i) && 32'(waddr_i) < DEPTH);

endmodule

bind lgn_ram_1r1w lgn_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_lgn_ram_1r1w_chk (
    .clk_i  (clk_i),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .we_i   (we_i),
    .waddr_i(waddr_i)
);
