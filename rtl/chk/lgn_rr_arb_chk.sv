// Assertions of the round-robin arbiter.
module lgn_rr_arb_chk #(
    parameter  int unsigned NUM   = 4,
    localparam int unsigned IDX_W = (NUM > 1) ? $clog2(NUM) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [  NUM-1:0] req_i,
    input logic             advance_i,
    input logic [  NUM-1:0] gnt_o,
    input logic [IDX_W-1:0] gnt_idx_o,
    input logic             gnt_valid_o
);
  // GRANT SHAPE
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> $onehot(gnt_o));

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_valid_o |-> gnt_o == '0);

  a_granted_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (req_i != '0));

  a_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> gnt_o[gnt_idx_o]);

  // FAIRNESS
  // After an advance the granted requester ranks last while others still request.
  a_no_repeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && gnt_valid_o
      |=> (req_i & ~$past(
      gnt_o
  )) == '0 || (gnt_o & $past(
      gnt_o
  )) == '0);

endmodule

bind lgn_rr_arb lgn_rr_arb_chk #(
    .NUM(NUM)
) u_lgn_rr_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (advance_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
);
