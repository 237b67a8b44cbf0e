// Retries, credit grants and reservation time-outs of a slice.
module lgn_slice_cov
  import lgn_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            ing_rsp_valid,
    input logic                                            rsp_ing_ready,
    input lgn_slice_rsp_t                                  ing_rsp,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] ing_dist_grant,
    input logic                                            credit_timeout,
    input logic           [  NUM_TRK-1:0]                  trk_free,
    input logic           [  NUM_TRK-1:0][LINE_ADDR_W-1:0] trk_line
);

  localparam int unsigned MIN_SET_W = 9;

  logic retry;
  logic one_set;

  assign retry = ing_rsp_valid && rsp_ing_ready && ing_rsp.rsp.rtype == RSP_RETRY;

  // Compared on the set bits that every build has, so that this holds at any set count
  always_comb begin
    one_set = trk_free == '0;
    for (int unsigned trk = 1; trk < NUM_TRK; trk++) begin
      if (trk_line[trk][MIN_SET_W-1:0] != trk_line[0][MIN_SET_W-1:0]) one_set = 1'b0;
    end
  end

  covergroup cg_retry_credit @(posedge clk_i);
    option.per_instance = 0;
    cp_retry_one_set: coverpoint retry iff (rst_ni && one_set) {
      bins retry = {1'b1};
    }
    cp_grant: coverpoint (ing_dist_grant != '0) iff (rst_ni) {
      bins grant = {1'b1};
    }
    cp_timeout: coverpoint credit_timeout iff (rst_ni) {
      bins timeout = {1'b1};
    }
  endgroup

  cg_retry_credit cg_retry_credit_i = new();

endmodule

bind lgn_slice lgn_slice_cov u_lgn_slice_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ing_rsp_valid (ing_rsp_valid),
    .rsp_ing_ready (rsp_ing_ready),
    .ing_rsp       (ing_rsp),
    .ing_dist_grant(u_ingress.ing_dist_grant_o),
    .credit_timeout(u_ingress.u_credit.timeout_valid_o),
    .trk_free      (u_tracker.free),
    .trk_line      (u_tracker.line)
);
