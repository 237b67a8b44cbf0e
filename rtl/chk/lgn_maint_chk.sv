// Assertions of the maintenance engine.
module lgn_maint_chk
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        mt_sweep_done_o,
    input logic        mt_tp_req_valid_o,
    input logic        tp_mt_req_ready_i,
    input lgn_mt_req_t mt_tp_req_o,
    input logic        mt_da_req_valid_o,
    input logic        da_mt_req_ready_i,
    input lgn_da_req_t mt_da_req_o
);
  int unsigned sweeps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeps <= 0;
    end else if (mt_tp_req_valid_o && tp_mt_req_ready_i && mt_tp_req_o.op == TP_OP_SWEEP) begin
      sweeps <= sweeps + 1;
    end
  end

  // HANDSHAKES
  a_tp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_o && !tp_mt_req_ready_i |=> mt_tp_req_valid_o && $stable(
      mt_tp_req_o
  ));

  a_da_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_da_req_valid_o && !da_mt_req_ready_i |=> mt_da_req_valid_o && $stable(
      mt_da_req_o
  ));

  // RESET SWEEP
  a_done_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_sweep_done_o |=> mt_sweep_done_o);

  a_done_after_all_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_sweep_done_o |-> sweeps == SETS);

  a_sweep_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_o && mt_tp_req_o.op == TP_OP_SWEEP |-> !mt_sweep_done_o);

  a_sweep_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_o && mt_tp_req_o.op == TP_OP_SWEEP |-> 32'(mt_tp_req_o.line) == sweeps);

endmodule

bind lgn_maint lgn_maint_chk #(
    .SETS(SETS)
) u_lgn_maint_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .mt_sweep_done_o  (mt_sweep_done_o),
    .mt_tp_req_valid_o(mt_tp_req_valid_o),
    .tp_mt_req_ready_i(tp_mt_req_ready_i),
    .mt_tp_req_o      (mt_tp_req_o),
    .mt_da_req_valid_o(mt_da_req_valid_o),
    .da_mt_req_ready_i(da_mt_req_ready_i),
    .mt_da_req_o      (mt_da_req_o)
);
