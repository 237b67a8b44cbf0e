// Assertions on tag pipeline issue, outcomes, busy ways and data array requests.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_tag_pipe_chk
  import lgn_pkg::*;
#(
    parameter  int unsigned WAYS     = NUM_WAYS,
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [NUM_CLASSES-1:0]            ing_tp_head_valid_i,
    input logic         [NUM_CLASSES-1:0]            tp_ing_head_pop_o,
    input logic         [NUM_CLASSES-1:0][TRK_W-1:0] ing_tp_head_trk_i,
    input logic                                      trk_tp_wake_valid_i,
    input logic                                      tp_trk_wake_pop_o,
    input logic                                      mt_tp_req_valid_i,
    input logic                                      tp_mt_req_ready_o,
    input lgn_mt_req_t                               mt_tp_req_i,
    input logic                                      tp_out_valid_o,
    input lgn_tp_out_t                               tp_out_o,
    input logic                                      tp_da_req_valid_o,
    input lgn_da_req_t                               tp_da_req_o,
    input logic                                      da_tp_full_i,
    input logic         [  NUM_PORTS-1:0]            rsp_tp_can_rsv_i,
    input logic                                      tp_rsp_rsv_valid_o,
    input logic         [     PORT_W-1:0]            tp_rsp_rsv_port_o,
    input logic                                      tp_rsp_rel_valid_o,
    input logic         [            1:0]            tp_rsp_rel_count_o,
    input lgn_err_evt_t                              tp_err_o,

    // INTERNAL STATE
    input logic                   issue_valid,
    input logic                   issue_hold,
    input logic                   withhold,
    input logic                   t0_valid,
    input lgn_tp_op_e             t0_op,
    input logic       [TRK_W-1:0] t0_trk,
    input logic                   front_busy,
    input logic                   write_pending,
    input logic       [ WAYS-1:0] busy,
    input logic                   s4_rsv,
    input logic       [      4:1] stage_valid,
    input logic       [      4:1] merge_q,
    input logic       [      4:1] merge_compare,
    input logic       [      2:0] busy_q,
    input logic       [      2:0] busy_compare,
    input logic                   s4_own_entry,
    input logic                   s4_stale_hit,
    input lgn_tp_op_e             s4_op,
    input logic                   tag_addr_ok,
    input logic                   repl_addr_ok,
    input logic                   repl_miss,
    input logic                   quota_stale,
    input logic                   s4_lookup_hit,
    input logic                   s4_plain_hit,
    input logic                   s4_blocked      // behind an install block, no chain to join
);

  localparam int unsigned WAIT_W = 8;

  logic [WAIT_W-1:0] maint_wait_q;
  logic [       2:0] settled_q;  // cycles out of reset, up to the pipeline depth
  logic [       2:0] outstanding_rsv;

  // Cycles that the maintenance engine waited with a free slot available
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_wait_q <= '0;
    end else if (!mt_tp_req_valid_i || tp_mt_req_ready_o) begin
      maint_wait_q <= '0;
    end else if (!issue_hold && !da_tp_full_i && !withhold && maint_wait_q != '1) begin
      maint_wait_q <= maint_wait_q + 1'b1;
    end
  end

  // The pipeline registers are cleared by reset, so the first four cycles after it have no
  // issue four cycles back to compare with.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 3'd4) begin
      settled_q <= settled_q + 3'd1;
    end
  end

  // RAM ADDRESS REGISTERS
  a_tag_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_addr_ok);

  a_repl_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repl_addr_ok);

  // ISSUE
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {tp_ing_head_pop_o, tp_trk_wake_pop_o, tp_mt_req_ready_o}
  ));

  a_pop_needs_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ({tp_ing_head_pop_o, tp_trk_wake_pop_o, tp_mt_req_ready_o} != '0) == issue_valid);

  a_head_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_ing_head_pop_o & ~ing_tp_head_valid_i) == '0);

  a_wake_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_trk_wake_pop_o |-> trk_tp_wake_valid_i);

  a_no_issue_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) da_tp_full_i |-> !issue_valid);

  a_row_write_takes_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_pending |-> !t0_valid);

  a_hold_blocks_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_hold |-> !issue_valid);

  // A revisited drain step that wins the share waits up to two more cycles for the slots
  // ahead of it to empty.
  a_maint_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_wait_q <= WAIT_W'(18));

  a_maint_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_i && !tp_mt_req_ready_o |=> mt_tp_req_valid_i && $stable(
      mt_tp_req_i
  ));

  a_reserve_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_rsp_rsv_valid_o |-> rsp_tp_can_rsv_i[tp_rsp_rsv_port_o]);

  // OUTCOMES
  a_one_outcome_per_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_q == 3'd4 |-> tp_out_valid_o == $past(
      t0_valid, 4
  ));

  a_no_hit_on_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind inside {TP_OUT_READ_HIT, TP_OUT_WRITE_HIT} |->
      !busy[tp_out_o.way[WAY_BITS-1:0]]);

  a_victim_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind == TP_OUT_MISS |-> !busy[tp_out_o.way[WAY_BITS-1:0]]);

  a_way_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o |-> 32'(tp_out_o.way) < WAYS);

  a_da_way_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_da_req_valid_o |-> 32'(tp_da_req_o.way) < WAYS);

  a_fill_only_on_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.need_fill |-> tp_out_o.kind == TP_OUT_MISS);

  a_write_back_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.victim_wb |-> tp_out_o.kind inside {TP_OUT_MISS, TP_OUT_MT_WB});

  // A tracker that holds its line entry is the head of its chain and never joins
  a_head_never_joins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.joins |-> !s4_own_entry &&
      tp_out_o.kind inside {TP_OUT_PARKED, TP_OUT_REPLAY} && tp_out_o.link != tp_out_o.trk);

  // A hit on a row written after it was read is replayed, never turned into a miss
  a_stale_hit_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && s4_stale_hit |-> tp_out_o.kind == TP_OUT_REPLAY);

  // The quota replay mark is read only for a lookup that does not hit, so it never
  // replays a hit
  a_hit_no_repl_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_lookup_hit |-> !repl_miss);

  a_plain_hit_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && s4_plain_hit |-> tp_out_o.kind inside {TP_OUT_READ_HIT, TP_OUT_WRITE_HIT});

  a_link_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind inside {TP_OUT_PARKED, TP_OUT_VIC_HIT, TP_OUT_VIC_WAIT} |->
      tp_out_o.link != tp_out_o.trk);

  // A parked lookup always joins a chain, and a lookup behind an install block with no chain
  // to join is replayed
  a_parked_joins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind == TP_OUT_PARKED |-> tp_out_o.joins);

  a_blocked_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && s4_blocked |-> tp_out_o.kind == TP_OUT_REPLAY && !tp_out_o.joins);

  // A walk step that meets a busy way waits for the allocation holding it
  a_busy_link_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind == TP_OUT_MT_BUSY && busy[tp_out_o.way[WAY_BITS-1:0]] &&
      s4_op inside {TP_OP_MT_CLEAN, TP_OP_MT_INVAL} |-> tp_out_o.link != tp_out_o.trk);

  // DATA ARRAY AND RESPONSE SPACE
  a_da_with_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_da_req_valid_o |-> tp_out_valid_o && (
      (tp_out_o.kind == TP_OUT_READ_HIT && tp_da_req_o.op == DA_RD_HIT) ||
      (tp_out_o.kind == TP_OUT_WRITE_HIT && tp_da_req_o.op == DA_WR_HIT) ||
      (tp_out_o.victim_wb && tp_da_req_o.op == DA_RD_VICTIM)));

  a_hit_has_da :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind inside {TP_OUT_READ_HIT, TP_OUT_WRITE_HIT} |->
      tp_da_req_valid_o && tp_da_req_o.beats != '0);

  a_release_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tp_rsp_rel_valid_o |-> $past(
      s4_rsv
  ) && tp_rsp_rel_count_o != 2'd0 && tp_rsp_rel_count_o <= 2'd2);

  a_read_hit_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_out_valid_o && tp_out_o.kind == TP_OUT_READ_HIT |-> s4_rsv);

  // EARLY SELECTS
  // The row merge selects are registered a cycle early and must match the set compare
  a_merge_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_valid & (merge_q ^ merge_compare)) == '0);

  a_busy_early_t4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[4] |-> busy_q[2] == busy_compare[2]);

  a_busy_early_t3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[3] |-> busy_q[1:0] == busy_compare[1:0]);

  // ERRORS
  a_error_codes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_err_o.valid |-> tp_err_o.code inside {ERR_TAG_CE, ERR_TAG_UE, ERR_REPL_PARITY});

  // QUOTA REPLAY BOUND
  // Trackers whose request has had a replay for stale quota flags since it issued from
  // its class queue. Such a request is issued again only behind two empty slots, so it
  // must never meet a second one.
  logic [NUM_TRK-1:0] quota_replayed_q;
  logic               quota_replay;
  logic               head_issue;
  logic [  TRK_W-1:0] head_trk;

  assign quota_replay = tp_out_valid_o && tp_out_o.kind == TP_OUT_REPLAY && repl_miss && quota_stale;
  assign head_issue = tp_ing_head_pop_o != '0;
  assign head_trk = ing_tp_head_trk_i[tp_ing_head_pop_o[1]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_replayed_q <= '0;
    end else begin
      if (head_issue) begin
        quota_replayed_q[head_trk] <= 1'b0;
      end
      if (quota_replay) begin
        quota_replayed_q[tp_out_o.trk] <= 1'b1;
      end
    end
  end

  a_quota_replay_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quota_replay |-> !quota_replayed_q[tp_out_o.trk]);

  a_quota_replayed_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0_valid && t0_op == TP_OP_REQ && quota_replayed_q[t0_trk] |->
      !stage_valid[1] && !stage_valid[2]);

  // A revisited drain step is decided at T3 on exact flags
  a_drain_revisit_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_mt_req_ready_o && mt_tp_req_i.drain && mt_tp_req_i.revisit |-> !front_busy);

  // REPLAY COUNT
  // Request outcomes, T4 replays and replays of misses whose quota flags went stale, of
  // this slice, printed at the end for the performance tests. The instance path names the
  // slice.
  longint unsigned lookups_q;
  longint unsigned replays_q;
  longint unsigned quota_replays_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q       <= 0;
      replays_q       <= 0;
      quota_replays_q <= 0;
    end else if (tp_out_valid_o && tp_out_o.kind <= TP_OUT_REPLAY) begin
      lookups_q <= lookups_q + 1;
      replays_q <= replays_q + longint'(tp_out_o.kind == TP_OUT_REPLAY);
      quota_replays_q <= quota_replays_q
          + longint'(tp_out_o.kind == TP_OUT_REPLAY && repl_miss && quota_stale);
    end
  end

  final begin
    $display("INFO: %m: %0d T4 replays in %0d request outcomes", replays_q, lookups_q);
    $display("quota replays: %0d of %0d lookups", quota_replays_q, lookups_q);
  end

endmodule

bind lgn_tag_pipe lgn_tag_pipe_chk #(
    .WAYS(WAYS)
) u_lgn_tag_pipe_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ing_tp_head_valid_i(ing_tp_head_valid_i),
    .tp_ing_head_pop_o(tp_ing_head_pop_o),
    .ing_tp_head_trk_i(ing_tp_head_trk_i),
    .trk_tp_wake_valid_i(trk_tp_wake_valid_i),
    .tp_trk_wake_pop_o(tp_trk_wake_pop_o),
    .mt_tp_req_valid_i(mt_tp_req_valid_i),
    .tp_mt_req_ready_o(tp_mt_req_ready_o),
    .mt_tp_req_i(mt_tp_req_i),
    .tp_out_valid_o(tp_out_valid_o),
    .tp_out_o(tp_out_o),
    .tp_da_req_valid_o(tp_da_req_valid_o),
    .tp_da_req_o(tp_da_req_o),
    .da_tp_full_i(da_tp_full_i),
    .rsp_tp_can_rsv_i(rsp_tp_can_rsv_i),
    .tp_rsp_rsv_valid_o(tp_rsp_rsv_valid_o),
    .tp_rsp_rsv_port_o(tp_rsp_rsv_port_o),
    .tp_rsp_rel_valid_o(tp_rsp_rel_valid_o),
    .tp_rsp_rel_count_o(tp_rsp_rel_count_o),
    .tp_err_o(tp_err_o),
    .issue_valid(issue_valid),
    .issue_hold(issue_hold),
    .withhold(trk_tp_withhold_i),
    .t0_valid(t0_valid),
    .t0_op(req_q.op),
    .t0_trk(req_q.trk),
    .front_busy(front_busy),
    .write_pending(result_q.tag_write),
    .busy(busy),
    .s4_rsv(s4_q.rsv),
    .stage_valid({s4_q.valid, s3_q.valid, s2_q.valid, s1_q.valid}),
    .merge_q(merge_q),
    .merge_compare({
      result_q.tag_write && result_q.set == s4_q.attr.line[SET_W-1:0],
      result_q.tag_write && result_q.set == s3_q.attr.line[SET_W-1:0],
      result_q.tag_write && result_q.set == s2_q.attr.line[SET_W-1:0],
      result_q.tag_write && result_q.set == s1_q.attr.line[SET_W-1:0]
    }),
    .busy_q({t4_result1_busy_q, t3_result1_busy_q, t3_result2_busy_q}),
    .busy_compare({
      result_q.valid && result_q.alloc && result_q.set == s4_q.attr.line[SET_W-1:0],
      result_q.valid && result_q.alloc && result_q.set == s3_q.attr.line[SET_W-1:0],
      result2_set_q == s3_q.attr.line[SET_W-1:0]
    }),
    .s4_own_entry(s4_hazard_q.own_entry),
    .s4_stale_hit(s4_q.op == TP_OP_REQ && s4_hit_q && t4_stale),
    .s4_op(s4_q.op),
    .tag_addr_ok(tag_addr_q == (result_q.tag_write ? result_q.set : req_q.attr.line[SET_W-1:0])),
    .repl_addr_ok(repl_addr_q == req_q.attr.line[SET_W-1:0]),
    .repl_miss(repl_res_valid),
    .quota_stale(u_repl.quota_stale_q),
    .s4_lookup_hit(s4_q.valid && s4_q.op == TP_OP_REQ && s4_hit_q),
    .s4_plain_hit(
        s4_q.valid && s4_q.op == TP_OP_REQ && s4_hit_q && !t4_stale && !t4_chain &&
        !t4_hazard.block && !busy[t4_way]
    ),
    .s4_blocked(s4_q.op == TP_OP_REQ && t4_hazard.block && !t4_chain)
);
