// Assertions of the maintenance engine.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_maint_chk
  import lgn_pkg::*;
#(
    parameter  int unsigned SETS     = DEFAULT_SETS,
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_BITS = $clog2(TRACKERS)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        mt_sweep_done_o,
    input logic                        mt_tp_req_valid_o,
    input logic                        tp_mt_req_ready_i,
    input lgn_mt_req_t                 mt_tp_req_o,
    input logic                        tp_out_valid_i,
    input lgn_tp_out_t                 tp_out_i,
    input logic                        mt_ing_alloc_req_o,
    input logic                        ing_mt_alloc_gnt_i,
    input logic         [TRACKERS-1:0] trk_mt_wr_pending_i,
    input logic                        mt_da_req_valid_o,
    input logic                        da_mt_req_ready_i,
    input lgn_da_req_t                 mt_da_req_o,
    input logic                        mt_regs_done_o,
    input lgn_err_evt_t                mt_err_o,

    // INTERNAL STATE
    input logic                walk_active,
    input logic                walk_end,
    input logic                wait_end,
    input logic                out_walk,
    input logic                step_staged,
    input logic                req_valid,
    input logic                head_ready,
    input logic [TRK_BITS-1:0] head_link,
    input logic                revisit_push,
    input logic                revisit_valid,
    input logic [         4:0] revisit_count,
    input logic [         2:0] steps_q,
    input logic                scrub_step_q,
    input logic                scrub_stage,
    input logic                scrub_due_q,
    input logic                scrub_sweeping,
    input logic [        15:0] scrub_period,

    // TRACKERS AND LINE BUFFER
    input logic                         fill_done_valid_i,
    input lgn_mem_done_t                fill_done_i,
    input logic          [TRACKERS-1:0] trk_aw_out,
    input logic          [TRACKERS-1:0] trk_vic_wait
);
  localparam int unsigned MAX_STEPS = 4;
  localparam int unsigned REVISIT_DEPTH = 16;
  // Waits on the memory are not counted. The waits left are on the tag pipeline, the data
  // array, the issue slots and requesters taking their responses, and the limit is a wide
  // margin over them.
  localparam int unsigned PROGRESS_LIMIT = 30_000;

  int unsigned                sweeps;
  int unsigned                idle_cycles;
  logic        [TRACKERS-1:0] recorded_q;
  logic                       walked_q;  // a walk ended and its done has not been reported

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeps <= 0;
    end else if (mt_tp_req_valid_o && tp_mt_req_ready_i && mt_tp_req_o.op == TP_OP_SWEEP) begin
      sweeps <= sweeps + 1;
    end
  end

  // Trackers with a memory write at the end of the walk, kept until each write has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
    end else if (walk_end) begin
      recorded_q <= trk_mt_wr_pending_i;
    end else begin
      recorded_q <= recorded_q & trk_mt_wr_pending_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= 1'b0;
    end else if (walk_end || mt_regs_done_o) begin
      walked_q <= walk_end;
    end
  end

  // WAITS ON THE MEMORY
  // Maintenance trackers with a write-back, from the MT_WB outcome until the write has
  // ended, and trackers whose allocation waits for its fill, from the miss to the fill.
  logic [TRACKERS-1:0] mt_wb_q;
  logic [TRACKERS-1:0] fill_wait_q;
  logic [TRACKERS-1:0] mt_wb_set;
  logic [TRACKERS-1:0] fill_wait_set;
  logic [TRACKERS-1:0] fill_wait_clear;
  logic                wait_b_q;  // recorded writes of the walk still pending
  logic                mem_writing;
  logic                grant_wait;
  logic                holder_wait;
  logic                walk_mem_wait;
  logic                walk_moved;

  always_comb begin
    mt_wb_set       = '0;
    fill_wait_set   = '0;
    fill_wait_clear = '0;
    if (out_walk && tp_out_i.kind == TP_OUT_MT_WB) begin
      mt_wb_set[tp_out_i.trk[TRK_BITS-1:0]] = 1'b1;
    end
    if (tp_out_valid_i && tp_out_i.kind == TP_OUT_MISS && tp_out_i.need_fill) begin
      fill_wait_set[tp_out_i.trk[TRK_BITS-1:0]] = 1'b1;
    end
    if (fill_done_valid_i) begin
      fill_wait_clear[fill_done_i.trk[TRK_BITS-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mt_wb_q     <= '0;
      fill_wait_q <= '0;
    end else begin
      mt_wb_q     <= (mt_wb_q & trk_mt_wr_pending_i) | mt_wb_set;
      fill_wait_q <= (fill_wait_q & ~fill_wait_clear) | fill_wait_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_b_q <= 1'b0;
    end else if (walk_end || wait_end) begin
      wait_b_q <= walk_end;
    end
  end

  // A step that is refused a tracker while a maintenance write-back waits for the memory
  // waits on the memory, because a write-back holds its tracker until its B. At 9 trackers
  // one such tracker already stops every further step. A revisit waits on the memory while
  // the allocation that it follows waits for its fill.
  assign mem_writing = trk_aw_out != '0 || (mt_wb_q & trk_vic_wait) != '0;
  assign grant_wait = mt_ing_alloc_req_o && !ing_mt_alloc_gnt_i && mt_wb_q != '0 && mem_writing;
  assign holder_wait = !req_valid && !mt_ing_alloc_req_o && revisit_valid && !head_ready &&
      fill_wait_q[head_link];
  assign walk_mem_wait = walk_active ? (grant_wait || holder_wait) : mem_writing;

  // PROGRESS
  // A walk and its wait for the recorded writes move on with every step staged, walk
  // outcome or recorded write that ends. A pending drain is not counted, because it starts
  // only when the walker is idle.
  assign walk_moved = step_staged || out_walk || walk_end ||
      (recorded_q & ~trk_mt_wr_pending_i) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles <= 0;
    end else if (!(walk_active || wait_b_q) || walk_moved) begin
      idle_cycles <= 0;
    end else if (!walk_mem_wait) begin
      idle_cycles <= idle_cycles + 1;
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

  a_da_scrub_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_da_req_valid_o |-> mt_da_req_o.op == DA_RD_SCRUB && $onehot(
      mt_da_req_o.beats
  ));

  a_alloc_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_ing_alloc_req_o |-> mt_sweep_done_o);

  a_step_has_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_o && mt_tp_req_o.op != TP_OP_SWEEP |-> $past(
      mt_ing_alloc_req_o && ing_mt_alloc_gnt_i
  ) || $past(
      mt_tp_req_valid_o && !tp_mt_req_ready_i
  ));

  a_step_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_tp_req_valid_o |-> mt_tp_req_o.op inside {TP_OP_SWEEP, TP_OP_MT_CLEAN, TP_OP_MT_INVAL,
                                                   TP_OP_MT_SCRUB});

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

  // WALK
  a_steps_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(steps_q) <= MAX_STEPS);

  a_revisit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revisit_push |-> 32'(revisit_count) < REVISIT_DEPTH);

  a_walk_end_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_end |-> steps_q == '0 && !revisit_valid && !out_walk);

  a_walk_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_cycles < PROGRESS_LIMIT);

  // DONE
  a_done_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_regs_done_o |-> recorded_q == '0);

  a_done_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_regs_done_o |-> walked_q && !walk_active);

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_regs_done_o |=> !mt_regs_done_o);

  // SCRUB PERIOD
  // A scrub becomes due exactly SCRUB.PERIOD cycles after the previous step was staged,
  // while the period is unchanged and no sweep runs.
  logic [16:0] scrub_since_q;
  logic        scrub_timed_q;
  logic [15:0] scrub_period_q;
  logic        scrub_due_prev_q;
  logic        scrub_stage_prev_q;
  logic        scrub_due_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_since_q <= '0;
      scrub_timed_q <= 1'b0;
      scrub_period_q <= '0;
      scrub_due_prev_q <= 1'b0;
      scrub_stage_prev_q <= 1'b0;
    end else begin
      scrub_period_q <= scrub_period;
      scrub_due_prev_q <= scrub_due_q;
      scrub_stage_prev_q <= scrub_stage;
      if (scrub_stage) begin
        scrub_since_q <= 17'd1;
      end else if (scrub_since_q != '1) begin
        scrub_since_q <= scrub_since_q + 17'd1;
      end
      if (scrub_sweeping || scrub_period != scrub_period_q || scrub_period == '0) begin
        scrub_timed_q <= 1'b0;
      end else if (scrub_stage) begin
        scrub_timed_q <= 1'b1;
      end
    end
  end

  assign scrub_due_start = scrub_due_q && (!scrub_due_prev_q || scrub_stage_prev_q);

  a_scrub_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_timed_q && scrub_period == scrub_period_q && scrub_due_start |->
      scrub_since_q == 17'(scrub_period));

  a_err_drain_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_err_o.valid |-> mt_err_o.code == ERR_DRAIN_OVER_QUOTA);

endmodule

// Bound to the slice, so that the checker sees the trackers' memory state
bind lgn_slice lgn_maint_chk #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_lgn_maint_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .mt_sweep_done_o    (u_maint.mt_sweep_done_o),
    .mt_tp_req_valid_o  (u_maint.mt_tp_req_valid_o),
    .tp_mt_req_ready_i  (u_maint.tp_mt_req_ready_i),
    .mt_tp_req_o        (u_maint.mt_tp_req_o),
    .tp_out_valid_i     (u_maint.tp_out_valid_i),
    .tp_out_i           (u_maint.tp_out_i),
    .mt_ing_alloc_req_o (u_maint.mt_ing_alloc_req_o),
    .ing_mt_alloc_gnt_i (u_maint.ing_mt_alloc_gnt_i),
    .trk_mt_wr_pending_i(u_maint.trk_mt_wr_pending_i),
    .mt_da_req_valid_o  (u_maint.mt_da_req_valid_o),
    .da_mt_req_ready_i  (u_maint.da_mt_req_ready_i),
    .mt_da_req_o        (u_maint.mt_da_req_o),
    .mt_regs_done_o     (u_maint.mt_regs_done_o),
    .mt_err_o           (u_maint.mt_err_o),
    .walk_active        (u_maint.walk_active),
    .walk_end           (u_maint.walk_end),
    .wait_end           (u_maint.wait_end),
    .out_walk           (u_maint.out_walk),
    .step_staged        (u_maint.step_staged),
    .req_valid          (u_maint.req_valid_q),
    .head_ready         (u_maint.head_ready),
    .head_link          (u_maint.revisit_head.link),
    .revisit_push       (u_maint.revisit_push),
    .revisit_valid      (u_maint.revisit_valid),
    .revisit_count      (u_maint.revisit_count),
    .steps_q            (u_maint.steps_q),
    .scrub_step_q       (u_maint.scrub_step_q),
    .scrub_stage        (u_maint.scrub_stage),
    .scrub_due_q        (u_maint.scrub_due_q),
    .scrub_sweeping     (u_maint.scrub_sweeping),
    .scrub_period       (u_maint.regs_mt_scrub_period_i),
    .fill_done_valid_i  (lbuf_trk_fill_done_valid),
    .fill_done_i        (lbuf_trk_fill_done),
    .trk_aw_out         (u_tracker.aw_out),
    .trk_vic_wait       (u_tracker.vic_wait)
);
