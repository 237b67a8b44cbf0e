// Assertions of the maintenance engine.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_maint_chk
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned TRACKERS = NUM_TRK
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
    input logic        walk_active,
    input logic        walk_end,
    input logic        out_walk,
    input logic        step_staged,
    input logic        revisit_push,
    input logic        revisit_valid,
    input logic [ 4:0] revisit_count,
    input logic [ 2:0] steps_q,
    input logic        scrub_step_q,
    input logic        scrub_stage,
    input logic        scrub_due_q,
    input logic        scrub_sweeping,
    input logic [15:0] scrub_period
);
  localparam int unsigned MAX_STEPS = 4;
  localparam int unsigned REVISIT_DEPTH = 16;
  // An allocation that holds a way ends within the response bound, so a walk that neither
  // stages a step nor sees an outcome for this long has stopped.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles <= 0;
    end else if (!walk_active || step_staged || out_walk) begin
      idle_cycles <= 0;
    end else begin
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

bind lgn_maint lgn_maint_chk #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_lgn_maint_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .mt_sweep_done_o    (mt_sweep_done_o),
    .mt_tp_req_valid_o  (mt_tp_req_valid_o),
    .tp_mt_req_ready_i  (tp_mt_req_ready_i),
    .mt_tp_req_o        (mt_tp_req_o),
    .tp_out_valid_i     (tp_out_valid_i),
    .tp_out_i           (tp_out_i),
    .mt_ing_alloc_req_o (mt_ing_alloc_req_o),
    .ing_mt_alloc_gnt_i (ing_mt_alloc_gnt_i),
    .trk_mt_wr_pending_i(trk_mt_wr_pending_i),
    .mt_da_req_valid_o  (mt_da_req_valid_o),
    .da_mt_req_ready_i  (da_mt_req_ready_i),
    .mt_da_req_o        (mt_da_req_o),
    .mt_regs_done_o     (mt_regs_done_o),
    .mt_err_o           (mt_err_o),
    .walk_active        (walk_active),
    .walk_end           (walk_end),
    .out_walk           (out_walk),
    .step_staged        (step_staged),
    .revisit_push       (revisit_push),
    .revisit_valid      (revisit_valid),
    .revisit_count      (revisit_count),
    .steps_q            (steps_q),
    .scrub_step_q       (scrub_step_q),
    .scrub_stage        (scrub_stage),
    .scrub_due_q        (scrub_due_q),
    .scrub_sweeping     (scrub_sweeping),
    .scrub_period       (regs_mt_scrub_period_i)
);
