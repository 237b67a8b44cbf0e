// Outcome kinds of the tag pipeline.
module lgn_tag_pipe_cov
  import lgn_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        tp_out_valid_o,
    input lgn_tp_out_t tp_out_o
);

  covergroup cg_tp_outcome @(posedge clk_i);
    option.per_instance = 0;
    cp_kind: coverpoint tp_out_o.kind iff (rst_ni && tp_out_valid_o) {
      bins read_hit = {TP_OUT_READ_HIT};
      bins write_hit = {TP_OUT_WRITE_HIT};
      bins miss = {TP_OUT_MISS};
      bins parked = {TP_OUT_PARKED};
      bins set_wait = {TP_OUT_SET_WAIT};
      bins no_alloc = {TP_OUT_NO_ALLOC};
      bins writeback_hit = {TP_OUT_VIC_HIT};
      bins writeback_wait = {TP_OUT_VIC_WAIT};
      bins replay = {TP_OUT_REPLAY};
      bins fill_fail = {TP_OUT_FILL_FAIL};
      bins maint_done = {TP_OUT_MT_DONE};
      bins maint_writeback = {TP_OUT_MT_WB};
      bins maint_busy = {TP_OUT_MT_BUSY};
      bins install = {TP_OUT_INSTALL};
    }
  endgroup

  cg_tp_outcome cg_tp_outcome_i = new();

endmodule

bind lgn_tag_pipe lgn_tag_pipe_cov u_lgn_tag_pipe_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tp_out_valid_o(tp_out_valid_o),
    .tp_out_o      (tp_out_o)
);
