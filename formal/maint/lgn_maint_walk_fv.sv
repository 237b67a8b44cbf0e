// One maintenance engine whose tag pipeline, trackers and registers are free within their rules.
module lgn_maint_walk_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned TRACKERS = MIN_TRK,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic clk_i,

    // TAG PIPELINE
    input logic                        tp_mt_req_ready_i,
    input logic                        tp_out_give_i,
    input logic        [            1:0] tp_out_pick_i,  // which step in flight is answered
    input lgn_tp_out_e                 tp_out_kind_i,
    input logic        [    TRK_W-1:0] tp_out_link_i,

    // TRACKERS AND INGRESS
    input logic                ing_mt_alloc_gnt_i,
    input logic [   TRK_W-1:0] ing_mt_alloc_trk_i,
    input logic [TRACKERS-1:0] trk_mt_wr_pending_i,
    input logic [TRACKERS-1:0] trk_mt_alloc_busy_i,

    // REGISTERS
    input logic regs_mt_valid_i,

    // FOLLOWED WAY
    input logic [SET_BITS-1:0] sym_set_i,
    input logic [WAY_BITS-1:0] sym_way_i
);

  localparam int unsigned MAX_STEPS = 4;
  localparam int unsigned COUNT_W = $clog2(MAX_STEPS + 1);

  // RESET
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // COMMANDS
  // Every command is a clean of every line and no partition goes over its quota, so no
  // drain runs. A walk ends with no step in flight and no revisit queued, so another
  // command or a drain before it leaves the same idle engine.
  lgn_mt_cmd_t mt_cmd;

  always_comb begin
    mt_cmd       = '0;
    mt_cmd.op    = MT_OP_CLEAN;
    mt_cmd.scope = MT_SCOPE_ALL;
  end

  // ENGINE
  logic                       mt_sweep_done;
  logic                       mt_tp_req_valid;
  lgn_mt_req_t                mt_tp_req;
  logic                       tp_out_valid;
  lgn_tp_out_t                tp_out;
  logic                       mt_ing_alloc_req;
  lgn_trk_attr_t              mt_ing_alloc_attr;
  logic                       mt_da_req_valid;
  lgn_da_req_t                mt_da_req;
  logic                       mt_regs_done;
  lgn_err_evt_t               mt_err;

  lgn_maint #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_maint (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .mt_sweep_done_o       (mt_sweep_done),
      .mt_tp_req_valid_o     (mt_tp_req_valid),
      .tp_mt_req_ready_i     (tp_mt_req_ready_i),
      .mt_tp_req_o           (mt_tp_req),
      .tp_out_valid_i        (tp_out_valid),
      .tp_out_i              (tp_out),
      .tp_mt_over_quota_i    ('0),
      .mt_ing_alloc_req_o    (mt_ing_alloc_req),
      .mt_ing_alloc_attr_o   (mt_ing_alloc_attr),
      .ing_mt_alloc_gnt_i    (ing_mt_alloc_gnt_i),
      .ing_mt_alloc_trk_i    (ing_mt_alloc_trk_i),
      .trk_mt_wr_pending_i   (trk_mt_wr_pending_i),
      .trk_mt_alloc_busy_i   (trk_mt_alloc_busy_i),
      .mt_da_req_valid_o     (mt_da_req_valid),
      .da_mt_req_ready_i     (1'b1),
      .mt_da_req_o           (mt_da_req),
      .da_mt_done_valid_i    (1'b0),
      .regs_mt_valid_i       (regs_mt_valid_i),
      .regs_mt_cmd_i         (mt_cmd),
      .regs_mt_scrub_period_i(16'd0),
      .mt_regs_done_o        (mt_regs_done),
      .mt_err_o              (mt_err)
  );

  // FOLLOWED WAY
  // The set and way are drawn in the reset cycle and held. The anyconst attribute does not
  // pass through read_slang, so the hold is explicit.
  logic [SET_BITS-1:0] sym_set;
  logic [WAY_BITS-1:0] sym_way;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sym_set <= sym_set_i;
      sym_way <= sym_way_i;
    end
  end

  // COMMAND
  // One command at a time, from its write to its done
  logic cmd_open_q;
  logic cmd_all_q;  // the open command cleans every line

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
      cmd_all_q  <= 1'b0;
    end else if (regs_mt_valid_i) begin
      cmd_open_q <= 1'b1;
      cmd_all_q  <= mt_cmd.op == MT_OP_CLEAN && mt_cmd.scope == MT_SCOPE_ALL;
    end else if (mt_regs_done) begin
      cmd_open_q <= 1'b0;
    end
  end

  // TAG PIPELINE
  // Every step taken is answered once, after one cycle or more, with its tracker, set and
  // way. Steps may be answered in any order, which covers replays in the tag pipeline.
  // Sweep lookups are not kept because the engine ignores their outcomes.
  typedef struct packed {
    logic [TRK_W-1:0]    trk;
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
    logic                follow;  // a clean of every line at the followed way
  } step_t;

  step_t              steps_q  [MAX_STEPS];
  logic [COUNT_W-1:0] count_q;
  logic               take;
  logic               give;
  logic [        1:0] pick;
  step_t              taken;
  step_t              head;

  assign take = mt_tp_req_valid && tp_mt_req_ready_i && mt_tp_req.op != TP_OP_SWEEP;
  assign give = count_q != '0 && tp_out_give_i;
  assign pick = tp_out_pick_i;
  assign head = steps_q[pick];

  always_comb begin
    taken.trk = mt_tp_req.trk;
    taken.set = mt_tp_req.line[SET_BITS-1:0];
    taken.way = mt_tp_req.way[WAY_BITS-1:0];
    taken.follow = cmd_open_q && cmd_all_q && mt_tp_req.op == TP_OP_MT_CLEAN &&
        !mt_tp_req.by_addr && !mt_tp_req.by_part && !mt_tp_req.drain &&
        mt_tp_req.line[SET_BITS-1:0] == sym_set && mt_tp_req.way[WAY_BITS-1:0] == sym_way;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (take != give) begin
      count_q <= take ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < MAX_STEPS; slot++) begin
      if (give && slot >= 32'(pick)) begin
        steps_q[slot] <= (slot + 1 < MAX_STEPS) ? steps_q[slot+1] : '0;
      end
      if (take && 32'(count_q) - 32'(give) == slot) begin
        steps_q[slot] <= taken;
      end
    end
  end

  always_comb begin
    tp_out_valid = give;
    tp_out       = '0;
    tp_out.kind  = tp_out_kind_i;
    tp_out.trk   = head.trk;
    tp_out.line  = LINE_ADDR_W'(head.set);
    tp_out.way   = WAY_W'(head.way);
    tp_out.link  = tp_out_link_i;
  end

  // WALK ORDER
  // Steps from the cursor of a clean of every line, counted from its command
  localparam int unsigned WAY_COUNT = SETS * WAYS;
  localparam int unsigned ORDER_W = SET_BITS + WAY_BITS + 1;

  logic [ORDER_W-1:0] order_q;
  logic               cursor_take;
  logic               revisit_take;

  assign cursor_take = take && !mt_tp_req.revisit;
  assign revisit_take = take && mt_tp_req.revisit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else if (regs_mt_valid_i) begin
      order_q <= '0;
    end else if (cursor_take) begin
      order_q <= order_q + 1'b1;
    end
  end

  // FOLLOWED STEP
  // Whether the clean reached the followed way with an answer other than MT_BUSY, and
  // whether the write-back that it caused has ended. The write counts as ended in the
  // first cycle after the answer in which its tracker reports no memory write. That a
  // tracker reports one from the cycle after its MT_WB until the B of its write is the
  // tracker's side, checked on the slice by the flush tasks.
  logic               visited_q;
  logic               revisited_q;  // met busy before it was reached
  logic               wb_seen_q;
  logic               wb_open_q;
  logic               wb_late_q;  // the write ended after the walk
  logic [TRK_W-1:0]   wb_trk_q;
  logic               follow_out;

  assign follow_out = give && head.follow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q   <= 1'b0;
      revisited_q <= 1'b0;
      wb_seen_q   <= 1'b0;
      wb_open_q   <= 1'b0;
      wb_late_q   <= 1'b0;
      wb_trk_q    <= '0;
    end else if (regs_mt_valid_i) begin
      visited_q   <= 1'b0;
      revisited_q <= 1'b0;
      wb_seen_q   <= 1'b0;
      wb_open_q   <= 1'b0;
      wb_late_q   <= 1'b0;
    end else begin
      if (follow_out && tp_out_kind_i != TP_OUT_MT_BUSY) begin
        visited_q <= 1'b1;
      end
      if (follow_out && tp_out_kind_i == TP_OUT_MT_BUSY) begin
        revisited_q <= 1'b1;
      end
      if (follow_out && tp_out_kind_i == TP_OUT_MT_WB) begin
        wb_seen_q <= 1'b1;
        wb_open_q <= 1'b1;
        wb_trk_q  <= head.trk;
      end else if (wb_open_q && !trk_mt_wr_pending_i[wb_trk_q]) begin
        wb_open_q <= 1'b0;
        wb_late_q <= u_maint.phase_q == 3'd4;  // PHASE_WAIT_B
      end
    end
  end

  logic clean_done;

  assign clean_done = mt_regs_done && cmd_open_q && cmd_all_q;

  // ASSUMPTIONS
  always_comb begin
    if (rst_ni) begin
      // A command is written only while none is open, as the registers refuse one
      if (regs_mt_valid_i) begin
        assume (!cmd_open_q);
      end

      // Trackers exist, and an answer is one of the maintenance outcomes
      if (ing_mt_alloc_gnt_i) begin
        assume (32'(ing_mt_alloc_trk_i) < TRACKERS);
      end
      if (give) begin
        assume (32'(pick) < 32'(count_q));
        assume (tp_out_kind_i inside {TP_OUT_MT_DONE, TP_OUT_MT_WB, TP_OUT_MT_BUSY});
        assume (32'(tp_out_link_i) < TRACKERS);
      end
    end
  end

  // PROPERTIES
  // The cursor of a clean of every line steps through the sets from 0 upward and the ways
  // of each set from 0 upward, once each. A revisit goes back to a way already passed.
  // The followed way is acted on once. The command reports done only after every step
  // has been answered, after the followed way was acted on, and after the write-back of
  // that way has ended.
  always_comb begin
    if (rst_ni) begin
      if (cursor_take) begin
        assert (32'(order_q) < WAY_COUNT);
        assert ({mt_tp_req.line[SET_BITS-1:0], mt_tp_req.way[WAY_BITS-1:0]} ==
                order_q[ORDER_W-2:0]);
        assert (mt_tp_req.op == TP_OP_MT_CLEAN);
        assert (!mt_tp_req.by_addr && !mt_tp_req.by_part && !mt_tp_req.drain);
      end
      if (revisit_take) begin
        assert ({1'b0, mt_tp_req.line[SET_BITS-1:0], mt_tp_req.way[WAY_BITS-1:0]} < order_q);
      end
      if (follow_out && tp_out_kind_i != TP_OUT_MT_BUSY) begin
        assert (!visited_q);
      end
      if (take) begin
        assert (32'(count_q) - 32'(give) < MAX_STEPS);
      end
      if (mt_regs_done) begin
        assert (cmd_open_q);
        assert (count_q == '0);
      end
      if (clean_done) begin
        assert (32'(order_q) == WAY_COUNT);
        assert (visited_q);
        assert (!wb_open_q);
      end
    end
  end

  // LEMMAS
  // Invariants of the engine that the induction needs. Until the cursor passes the
  // followed way no copy of its step exists. From then on its step is staged, in the
  // pipeline or queued for a revisit, exactly once, until it is acted on.
  localparam int unsigned REVISIT_DEPTH = 16;
  localparam int unsigned REVISIT_PTR_W = $clog2(REVISIT_DEPTH);
  localparam int unsigned TRK_BITS = $clog2(TRACKERS);

  typedef struct packed {
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
    logic [TRK_BITS-1:0] link;
  } revisit_t;  // as the engine queues it
  localparam logic [2:0] PHASE_WALK = 3'd3;
  localparam logic [2:0] PHASE_WAIT_B = 3'd4;

  logic [          2:0] phase;
  logic                 walking;
  logic                 passed;
  logic [  ORDER_W-1:0] cursor;  // cursor position, WAY_COUNT once done
  logic [  ORDER_W-1:0] staged;  // position of the staged step
  logic [          5:0] copies;  // copies of the followed step in flight
  logic                 follow_match;  // every queued step marked followed is at the followed way
  logic                 queued_passed;  // every step in flight lies before the cursor
  logic                 trackers_exist;
  revisit_t             revisit_entry;

  assign phase = u_maint.phase_q;
  assign walking = phase inside {PHASE_WALK, PHASE_WAIT_B};
  assign cursor = u_maint.cur_done_q ? ORDER_W'(WAY_COUNT) :
      {1'b0, u_maint.cur_set_q, u_maint.cur_way_q};
  assign passed = cursor > {1'b0, sym_set, sym_way};
  assign staged = {1'b0, u_maint.req_q.line[SET_BITS-1:0], u_maint.req_q.way[WAY_BITS-1:0]};

  always_comb begin
    copies = '0;
    if (u_maint.req_valid_q && staged == {1'b0, sym_set, sym_way}) begin
      copies = copies + 6'd1;
    end
    follow_match = 1'b1;
    queued_passed = !u_maint.req_valid_q || !u_maint.req_q.revisit || staged < order_q;
    trackers_exist = !u_maint.req_valid_q || 32'(u_maint.req_q.trk) < TRACKERS;
    for (int unsigned slot = 0; slot < MAX_STEPS; slot++) begin
      if (slot < 32'(count_q)) begin
        if (steps_q[slot].follow) begin
          copies = copies + 6'd1;
        end
        follow_match = follow_match && (steps_q[slot].follow ==
            (steps_q[slot].set == sym_set && steps_q[slot].way == sym_way));
        queued_passed = queued_passed && {1'b0, steps_q[slot].set, steps_q[slot].way} < order_q;
        trackers_exist = trackers_exist && 32'(steps_q[slot].trk) < TRACKERS;
      end
    end
    revisit_entry = '0;
    for (int unsigned entry = 0; entry < REVISIT_DEPTH; entry++) begin
      if ({1'b0, REVISIT_PTR_W'(REVISIT_PTR_W'(entry) - u_maint.u_revisit.rd_ptr_q)} <
          u_maint.u_revisit.count_q) begin
        revisit_entry = revisit_t'(u_maint.u_revisit.storage_q[entry]);
        if (revisit_entry.set == sym_set && revisit_entry.way == sym_way) begin
          copies = copies + 6'd1;
        end
        queued_passed = queued_passed &&
            {1'b0, revisit_entry.set, revisit_entry.way} < order_q;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (phase <= PHASE_WAIT_B);
      assert (u_maint.over_quota_q == '0);
      assert (u_maint.drain_pending_q == '0);
      assert (!u_maint.scrub_due_q && !u_maint.scrub_step_q && !u_maint.scrub_da_q);
      if (u_maint.cmd_pending_q) begin
        assert (u_maint.cmd_q == mt_cmd);
      end
      assert (cmd_open_q == (u_maint.cmd_pending_q || walking || mt_regs_done));
      assert (!(u_maint.cmd_pending_q && (walking || mt_regs_done)));
      assert (cmd_all_q || !cmd_open_q);
      if (walking) begin
        assert (u_maint.job_q.op == MT_OP_CLEAN && u_maint.job_q.scope == MT_SCOPE_ALL);
        assert (!u_maint.job_q.drain);
      end
      if (u_maint.req_valid_q) begin
        assert (phase == PHASE_WALK);
        assert (u_maint.req_q.op == TP_OP_MT_CLEAN);
        assert (!u_maint.req_q.by_addr && !u_maint.req_q.by_part && !u_maint.req_q.drain);
      end
      assert (32'(u_maint.steps_q) == 32'(count_q) + 32'(u_maint.req_valid_q));
      assert (32'(u_maint.steps_q) <= MAX_STEPS);
      assert (32'(u_maint.u_revisit.count_q) + 32'(u_maint.steps_q) <= REVISIT_DEPTH);
      if (phase != PHASE_WALK) begin
        assert (u_maint.u_revisit.count_q == '0);
        assert (u_maint.steps_q == '0);
      end
      assert (trackers_exist);
      assert (follow_match);
      assert (u_maint.u_revisit.wr_ptr_q == u_maint.u_revisit.rd_ptr_q +
          REVISIT_PTR_W'(u_maint.u_revisit.count_q));

      // Walk order
      if (u_maint.cur_done_q) begin
        assert (u_maint.cur_set_q == '0 && u_maint.cur_way_q == '0);
      end
      assert (32'(order_q) <= WAY_COUNT);
      if (u_maint.cmd_pending_q) begin
        assert (order_q == '0);
      end
      if (phase == PHASE_WALK) begin
        assert (cursor == order_q + ORDER_W'(u_maint.req_valid_q && !u_maint.req_q.revisit));
      end
      if (u_maint.req_valid_q && !u_maint.req_q.revisit) begin
        assert (staged == order_q);
      end
      assert (queued_passed);
      if (phase == PHASE_WAIT_B || mt_regs_done) begin
        assert (32'(order_q) == WAY_COUNT);
      end

      // Copies of the followed step
      assert (copies <= 6'd1);
      if (u_maint.cmd_pending_q || (phase == PHASE_WALK && !passed)) begin
        assert (copies == '0 && !visited_q);
      end
      if (phase == PHASE_WALK && passed) begin
        assert (32'(copies) + 32'(visited_q) == 1);
      end
      if (phase == PHASE_WAIT_B || mt_regs_done) begin
        assert (visited_q);
      end
      if (wb_open_q) begin
        assert (32'(wb_trk_q) < TRACKERS);
        assert (walking);
      end
      if (wb_open_q && phase == PHASE_WAIT_B) begin
        assert (u_maint.wr_wait_q[wb_trk_q]);
      end
    end
  end

  // COVERS
  always_comb begin
    if (rst_ni) begin
      cover (clean_done && wb_seen_q);
      cover (clean_done && wb_seen_q && wb_late_q);
      cover (clean_done && revisited_q);
    end
  end

endmodule
