// Round-robin arbiter with a combinational grant.
module lgn_rr_arb #(
    parameter  int unsigned NUM   = 4,
    localparam int unsigned IDX_W = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [  NUM-1:0] req_i,
    input  logic             advance_i,
    output logic [  NUM-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);
  logic [NUM-1:0] mask_q;  // requesters at or after the pointer
  logic [NUM-1:0] mask_next;
  logic [NUM-1:0] req_masked;
  logic [NUM-1:0] req_pick;

  assign req_masked = req_i & mask_q;
  assign req_pick   = (req_masked != '0) ? req_masked : req_i;

  // LOWEST REQUEST
  always_comb begin
    gnt_o = '0;
    gnt_idx_o = '0;
    for (int i = NUM - 1; i >= 0; i--) begin
      if (req_pick[i]) begin
        gnt_o = '0;
        gnt_o[i] = 1'b1;
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  assign gnt_valid_o = req_i != '0;

  // POINTER
  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      mask_next[i] = i > int'(gnt_idx_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= (mask_next != '0) ? mask_next : '1;
    end
  end

endmodule
