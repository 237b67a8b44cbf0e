// Maintenance scopes that meet a busy way.
module lgn_maint_cov
  import lgn_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          revisit_push,  // a walk met a busy way
    input lgn_mt_scope_e job_scope,
    input logic          job_drain
);

  logic busy;

  // The scrubber also meets busy ways, so only a walk's outcome counts
  assign busy = rst_ni && revisit_push;

  covergroup cg_maint_busy @(posedge clk_i);
    option.per_instance = 0;
    cp_scope: coverpoint {job_drain, job_scope} iff (busy) {
      bins address = {{1'b0, MT_SCOPE_ADDR}};
      bins partition = {{1'b0, MT_SCOPE_PART}};
      bins all = {{1'b0, MT_SCOPE_ALL}};
      bins drain = {[{1'b1, 2'd0} : {1'b1, 2'd3}]};
    }
  endgroup

  cg_maint_busy cg_maint_busy_i = new();

endmodule

bind lgn_maint lgn_maint_cov u_lgn_maint_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .revisit_push(revisit_push),
    .job_scope   (job_q.scope),
    .job_drain   (job_q.drain)
);
