// Aging modes, interval rollovers, way masks and quotas of the replacement unit.
module lgn_repl_part_cov
  import lgn_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      boundary,
    input logic                                      aging_miss_q,
    input logic                                      hit_valid_i,
    input logic [   PART_W-1:0]                      hit_owner_i,
    input logic [     HG_W-1:0]                      hit_hg_i,
    input logic [NUM_PARTS-1:0][HG_W-1:0]            sphg_q,
    input logic                                      miss_valid_i,
    input logic [   PART_W-1:0]                      miss_part_i,
    input logic                                      occ_inc_valid_i,
    input logic [NUM_PARTS-1:0][NUM_WAYS-1:0]        way_mask_q,
    input logic [NUM_PARTS-1:0][QUOTA_W-1:0]         quota_q
);

  logic sphg_raise;
  logic full_mask_zero_quota;

  assign sphg_raise = hit_valid_i && hit_hg_i > sphg_q[hit_owner_i];
  assign full_mask_zero_quota = miss_valid_i && !occ_inc_valid_i
      && way_mask_q[miss_part_i] == '1 && quota_q[miss_part_i] == '0;

  covergroup cg_interval @(posedge clk_i);
    option.per_instance = 0;
    cp_aging: coverpoint aging_miss_q iff (rst_ni && boundary) {
      bins access_mode = {1'b0};
      bins miss_mode = {1'b1};
    }
    cp_rollover_hit: coverpoint sphg_raise iff (rst_ni && boundary) {
      bins raises_sphg = {1'b1};
    }
    cp_refused: coverpoint full_mask_zero_quota iff (rst_ni) {
      bins full_mask_zero_quota = {1'b1};
    }
  endgroup

  cg_interval cg_interval_i = new();

endmodule

bind lgn_repl_part lgn_repl_part_cov u_lgn_repl_part_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .boundary       (boundary),
    .aging_miss_q   (aging_miss_q),
    .hit_valid_i    (hit_valid_i),
    .hit_owner_i    (hit_owner_i),
    .hit_hg_i       (hit_hg_i),
    .sphg_q         (sphg_q),
    .miss_valid_i   (miss_valid_i),
    .miss_part_i    (miss_part_i),
    .occ_inc_valid_i(occ_inc_valid_i),
    .way_mask_q     (way_mask_q),
    .quota_q        (quota_q)
);
