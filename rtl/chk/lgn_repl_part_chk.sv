// Assertions on occupancy, quotas and the interval counter.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
module lgn_repl_part_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                      hit_valid_i,
    input logic                                      miss_valid_i,
    input logic                                      occ_inc_valid_i,
    input logic [           PART_W-1:0]              occ_inc_part_i,
    input logic                                      occ_dec_valid_i,
    input logic [           PART_W-1:0]              occ_dec_part_i,
    input logic [         NUM_WAYS-1:0]              occ_removed_i,
    input logic [         NUM_WAYS-1:0][ PART_W-1:0] occ_removed_part_i,
    input logic [        NUM_PARTS-1:0][  OCC_W-1:0] occ_q,
    input logic [        NUM_PARTS-1:0][QUOTA_W-1:0] quota_q,
    input logic [INTERVAL_LOG2_MAX-1:0]              miss_count_q,
    input logic                                      miss_pending_q,
    input logic [INTERVAL_LOG2_MAX-1:0]              interval_limit_q,
    input logic [INTERVAL_LOG2_MAX-1:0]              interval_limit_minus_one_q,
    input logic                                      boundary,
    input logic [        NUM_PARTS-1:0][   HG_W-1:0] phg_q,
    input logic [        NUM_PARTS-1:0]              thrashing_q,
    input logic [        NUM_PARTS-1:0]              at_quota_q,
    input logic [        NUM_PARTS-1:0]              over_quota_q,
    input logic [        NUM_PARTS-1:0][  WAY_W+1:0] slack_q,
    input logic [        NUM_PARTS-1:0]              at_quota_now,
    input logic [        NUM_PARTS-1:0]              over_quota_now,
    input logic [           PART_W-1:0]              choice_part_t3_i,
    input logic                                      part_quota_stale_q_o,
    input logic                                      part_drain_evict_q_o,
    input logic                                      part_drain_retry_q_o,
    input logic                                      cfg_load
);

  localparam int SLACK_MAX = 2 ** (WAY_W + 1) - 1;

  logic own_victim;
  logic underflow;
  int   occ_now    [NUM_PARTS];
  int   slack      [NUM_PARTS];

  assign own_victim = occ_dec_valid_i && occ_dec_part_i == occ_inc_part_i;

  // CHANGE STILL IN T5
  logic [NUM_PARTS-1:0][WAY_W:0] removed_count;
  logic                          delta_inc_valid_q;
  logic [   PART_W-1:0]          delta_inc_part_q;
  logic                          delta_dec_valid_q;
  logic [   PART_W-1:0]          delta_dec_part_q;
  logic [NUM_PARTS-1:0][WAY_W:0] delta_dec_count_q;

  always_comb begin
    removed_count = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (occ_removed_i[way]) begin
        removed_count[occ_removed_part_i[way]] = removed_count[occ_removed_part_i[way]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_inc_valid_q <= 1'b0;
      delta_inc_part_q  <= '0;
      delta_dec_valid_q <= 1'b0;
      delta_dec_part_q  <= '0;
      delta_dec_count_q <= '0;
    end else begin
      delta_inc_valid_q <= occ_inc_valid_i;
      delta_inc_part_q  <= occ_inc_part_i;
      delta_dec_valid_q <= occ_dec_valid_i;
      delta_dec_part_q  <= occ_dec_part_i;
      delta_dec_count_q <= removed_count;
    end
  end

  // Occupancy after the change still in T5. A decrement never finds fewer lines than it
  // removes.
  always_comb begin
    underflow = 1'b0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      int count;
      count = int'(occ_q[part]) - int'(delta_dec_count_q[part]);
      if (delta_inc_valid_q && delta_inc_part_q == PART_W'(part)) begin
        count = count + 1;
      end
      if (delta_dec_valid_q && delta_dec_part_q == PART_W'(part)) begin
        count = count - 1;
      end
      if (count < 0) begin
        underflow = 1'b1;
        count = 0;
      end
      occ_now[part] = count;
      slack[part]   = int'(occ_q[part]) - int'(quota_q[part]);
      if (slack[part] > SLACK_MAX) begin
        slack[part] = SLACK_MAX;
      end else if (slack[part] < -SLACK_MAX - 1) begin
        slack[part] = -SLACK_MAX - 1;
      end
    end
  end

  // OCCUPANCY
  a_alloc_below_quota :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occ_inc_valid_i && !own_victim |-> occ_now[occ_inc_part_i] < int'(quota_q[occ_inc_part_i]));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !underflow);

  a_alloc_is_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_inc_valid_i |-> miss_valid_i);

  // Registered quota flags follow the occupancy and quota of the same cycle
  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_quota
    a_at_quota_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_quota_q[part] == (32'(occ_q[part]) >= 32'(quota_q[part])));

    a_over_quota_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        over_quota_q[part] == (32'(occ_q[part]) > 32'(quota_q[part])));

    a_slack_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'($signed(
        slack_q[part]
    )) == slack[part]);

    // The slack is loaded with the flags from the same compare, so its sign gives them
    a_at_quota_slack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) at_quota_q[part] == ($signed(
        slack_q[part]
    ) >= 0));

    a_over_quota_slack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) over_quota_q[part] == ($signed(
        slack_q[part]
    ) >= 1));

    a_at_quota_now_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_quota_now[part] == (occ_now[part] >= int'(quota_q[part])));

    a_over_quota_now_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        over_quota_now[part] == (occ_now[part] > int'(quota_q[part])));
  end

  // QUOTA REPLAY
  // The flags that the choice read a cycle ago must be marked stale whenever they differ
  // from the flags after every lookup before its own, unless the configuration was loaded
  // between.
  logic [   PART_W-1:0] choice_part_q;
  logic                 choice_at_quota_q;
  logic [NUM_PARTS-1:0] choice_over_quota_q;

  always_ff @(posedge clk_i) begin
    choice_part_q       <= choice_part_t3_i;
    choice_at_quota_q   <= at_quota_q[choice_part_t3_i];
    choice_over_quota_q <= over_quota_q;
  end

  a_stale_covers_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      cfg_load
  ) && (choice_at_quota_q != at_quota_now[choice_part_q] || choice_over_quota_q != over_quota_now)
      |-> part_quota_stale_q_o);

  // DRAIN DECISION
  // A step allowed at T3 to evict must find its partition over its quota after every
  // lookup ahead of it, which is the exact check that T4 would make
  a_drain_evict_over_quota :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && part_drain_evict_q_o |-> occ_now[choice_part_q] > int'(quota_q[choice_part_q]));

  a_drain_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(part_drain_evict_q_o && part_drain_retry_q_o));

  // INTERVAL
  // The miss of the previous cycle is still pending in the count
  logic [INTERVAL_LOG2_MAX:0] interval_count;

  assign interval_count = (INTERVAL_LOG2_MAX + 1)'(miss_count_q) + (INTERVAL_LOG2_MAX + 1)'(
      miss_pending_q);

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hit_valid_i && miss_valid_i));

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      interval_count <= (INTERVAL_LOG2_MAX + 1)'(interval_limit_q));

  a_count_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary |=> interval_count == '0);

  a_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_valid_i && !boundary |=> interval_count == $past(
      interval_count
  ) + 1'b1);

  a_count_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !miss_valid_i && !boundary |=> interval_count == $past(
      interval_count
  ));

  a_limit_minus_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      interval_limit_minus_one_q == interval_limit_q - 1'b1);

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
    a_thrashing_alternates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thrashing_q[part] |-> phg_q[part] <= HG_W'(1));
  end

endmodule

bind lgn_repl_part lgn_repl_part_chk u_lgn_repl_part_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .hit_valid_i               (hit_valid_i),
    .miss_valid_i              (miss_valid_i),
    .occ_inc_valid_i           (occ_inc_valid_i),
    .occ_inc_part_i            (occ_inc_part_i),
    .occ_dec_valid_i           (occ_dec_valid_i),
    .occ_dec_part_i            (occ_dec_part_i),
    .occ_removed_i             (occ_removed_i),
    .occ_removed_part_i        (occ_removed_part_i),
    .occ_q                     (occ_q),
    .quota_q                   (quota_q),
    .miss_count_q              (miss_count_q),
    .miss_pending_q            (miss_pending_q),
    .interval_limit_q          (interval_limit_q),
    .interval_limit_minus_one_q(interval_limit_minus_one_q),
    .boundary                  (boundary),
    .phg_q                     (phg_q),
    .thrashing_q               (thrashing_q),
    .at_quota_q                (at_quota_q),
    .over_quota_q              (over_quota_q),
    .slack_q                   (slack_q),
    .at_quota_now              (at_quota_now),
    .over_quota_now            (over_quota_now),
    .choice_part_t3_i          (choice_part_t3_i),
    .part_quota_stale_q_o      (part_quota_stale_q_o),
    .part_drain_evict_q_o      (part_drain_evict_q_o),
    .part_drain_retry_q_o      (part_drain_retry_q_o),
    .cfg_load                  (cfg_load)
);
