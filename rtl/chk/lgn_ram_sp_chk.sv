// Assertions of the single-port RAM wrapper inputs.
module lgn_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk_i,
    input logic              req_i,
    input logic              we_i,
    input logic [ADDR_W-1:0] addr_i
);
  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i));

  a_access_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));

  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < DEPTH);

endmodule

bind lgn_ram_sp lgn_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_lgn_ram_sp_chk (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);
