// Partition state with free events and configuration.
module lgn_repl_part_fv
  import lgn_pkg::*;
#(
    parameter int unsigned FIRST_PART = 0,  // properties of partitions FIRST_PART to LAST_PART
    parameter int unsigned LAST_PART  = NUM_PARTS - 1
) (
    input logic clk_i,

    input lgn_part_cfg_t                            regs_repl_cfg_i,
    input logic                                     regs_repl_end_interval_i,
    input logic                                     hit_valid_i,
    input logic          [  PART_W-1:0]             hit_req_part_i,
    input logic          [  PART_W-1:0]             hit_owner_i,
    input logic          [    HG_W-1:0]             hit_hg_i,
    input logic                                     miss_valid_i,
    input logic                                     occ_inc_valid_i,
    input logic                                     occ_dec_valid_i,
    input logic          [  PART_W-1:0]             occ_dec_part_i,
    input logic          [NUM_WAYS-1:0]             occ_removed_i,
    input logic          [NUM_WAYS-1:0][PART_W-1:0] occ_removed_part_i,
    input logic                                     regs_repl_cnt_valid_i,
    input lgn_cnt_req_t                             regs_repl_cnt_req_i,
    input logic          [  PART_W-1:0]             miss_part_i,
    input logic                                     may_inc_valid_i,
    input logic                                     may_dec_valid_i,
    input logic          [  PART_W-1:0]             may_dec_part_i,
    input logic                                     may_dec_many_i,
    input logic          [  PART_W-1:0]             choice_part_t3_i
);

  localparam int unsigned LINES_MAX = 2 ** (OCC_W - 1);

  // RESET
  // One cycle of reset at the start, then none.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic                               aging_miss;
  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
  logic [NUM_PARTS-1:0]               stash_en;
  logic [NUM_PARTS-1:0][    HG_W-1:0] phg;
  logic [NUM_PARTS-1:0]               at_quota;
  logic [NUM_PARTS-1:0]               over_quota;
  logic [NUM_PARTS-1:0]               over_quota_now;
  logic                               quota_stale_q;
  logic                               drain_evict_q;
  logic                               drain_retry_q;
  logic                               boundary_q;
  logic                               cnt_valid;
  logic [    CNT_W-1:0]               cnt_value;

  lgn_repl_part u_part (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .regs_repl_cfg_i         (regs_repl_cfg_i),
      .regs_repl_end_interval_i(regs_repl_end_interval_i),
      .part_aging_miss_o       (aging_miss),
      .part_way_mask_o         (way_mask),
      .part_stash_en_o         (stash_en),
      .hit_valid_i             (hit_valid_i),
      .hit_req_part_i          (hit_req_part_i),
      .hit_owner_i             (hit_owner_i),
      .hit_hg_i                (hit_hg_i),
      .miss_valid_i            (miss_valid_i),
      .miss_part_i             (miss_part_i),
      .occ_inc_valid_i         (occ_inc_valid_i),
      .occ_inc_part_i          (miss_part_i),
      .occ_dec_valid_i         (occ_dec_valid_i),
      .occ_dec_part_i          (occ_dec_part_i),
      .occ_removed_i           (occ_removed_i),
      .occ_removed_part_i      (occ_removed_part_i),
      .may_inc_valid_i         (may_inc_valid_i),
      .may_inc_part_i          (miss_part_i),
      .may_dec_valid_i         (may_dec_valid_i),
      .may_dec_part_i          (may_dec_part_i),
      .may_dec_many_i          (may_dec_many_i),
      .choice_part_t3_i        (choice_part_t3_i),
      .part_phg_o              (phg),
      .part_at_quota_o         (at_quota),
      .part_over_quota_o       (over_quota),
      .part_over_quota_now_o   (over_quota_now),
      .part_quota_stale_q_o    (quota_stale_q),
      .part_drain_evict_q_o    (drain_evict_q),
      .part_drain_retry_q_o    (drain_retry_q),
      .part_boundary_q_o       (boundary_q),
      .regs_repl_cnt_valid_i   (regs_repl_cnt_valid_i),
      .regs_repl_cnt_req_i     (regs_repl_cnt_req_i),
      .repl_regs_cnt_valid_o   (cnt_valid),
      .repl_regs_cnt_value_o   (cnt_value)
  );

  // FLAGS READ AT T3
  // The victim choice of an operation reads the registered flags one cycle before its
  // operation reaches T4.
  logic [NUM_PARTS-1:0] at_quota_t3_q;
  logic [NUM_PARTS-1:0] over_quota_t3_q;
  logic [   PART_W-1:0] choice_part_q;
  logic                 cfg_load_q;

  always_ff @(posedge clk_i) begin
    at_quota_t3_q   <= at_quota;
    over_quota_t3_q <= over_quota;
    choice_part_q   <= choice_part_t3_i;
    cfg_load_q      <= u_part.cfg_load;
  end

  // LINES REMOVED PER PARTITION
  logic [NUM_PARTS-1:0][WAY_W:0] occ_dec_count;

  always_comb begin
    occ_dec_count = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (occ_removed_i[way]) begin
        occ_dec_count[occ_removed_part_i[way]] = occ_dec_count[occ_removed_part_i[way]] + 1'b1;
      end
    end
  end

  // OCCUPANCY BEFORE THE OPERATION AT T4
  // The registered occupancy with the change of the previous operation, still in T5, added.
  logic                            inc_valid_q;
  logic [   PART_W-1:0]            inc_part_q;
  logic                            dec_valid_q;
  logic [   PART_W-1:0]            dec_part_q;
  logic [NUM_PARTS-1:0][  WAY_W:0] dec_count_q;
  logic [NUM_PARTS-1:0][OCC_W+1:0] occ_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
      dec_valid_q <= 1'b0;
      dec_count_q <= '0;
    end else begin
      inc_valid_q <= occ_inc_valid_i;
      dec_valid_q <= occ_dec_valid_i;
      dec_count_q <= occ_dec_count;
    end
    inc_part_q <= miss_part_i;
    dec_part_q <= occ_dec_part_i;
  end

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic signed [OCC_W+1:0] count;
      count = $signed({2'b00, u_part.occ_q[part]}) - $signed((OCC_W + 2)'(dec_count_q[part]));
      if (inc_valid_q && inc_part_q == PART_W'(part)) begin
        count = count + 1;
      end
      if (dec_valid_q && dec_part_q == PART_W'(part)) begin
        count = count - 1;
      end
      occ_now[part] = (count < 0) ? '0 : count;
    end
  end

  // REMOVED LINES PER PARTITION IN T5
  // The count task asserts that the unit's count of removed lines matches the harness's
  // count. The other tasks cut the unit's count and assume the match, which keeps its adder
  // trees out of their induction.
`ifdef LGN_FV_COUNT
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_part.removed_count == dec_count_q);
    end
  end
`else
  always_comb begin
    if (rst_ni) begin
      assume (u_part.removed_count == dec_count_q);
    end
  end
`endif

  // Occupancy minus quota, saturated to the slack register's range
  function automatic logic signed [WAY_W+1:0] slack_of(input logic [OCC_W-1:0] occ,
                                                       input logic [QUOTA_W-1:0] quota);
    logic signed [OCC_W:0] diff;
    diff = $signed({1'b0, occ}) - $signed({1'b0, quota});
    if (diff > $signed((OCC_W + 1)'(2 ** (WAY_W + 1) - 1))) begin
      return (WAY_W + 2)'(2 ** (WAY_W + 1) - 1);
    end else if (diff < -$signed((OCC_W + 1)'(2 ** (WAY_W + 1)))) begin
      return (WAY_W + 2)'(-(2 ** (WAY_W + 1)));
    end
    return (WAY_W + 2)'(diff);
  endfunction

  function automatic logic signed [WAY_W+1:0] delta_of(input int unsigned part);
    logic signed [WAY_W+1:0] delta;
    delta = -$signed((WAY_W + 2)'(dec_count_q[part]));
    if (inc_valid_q && inc_part_q == PART_W'(part)) begin
      delta = delta + 1;
    end
    if (dec_valid_q && dec_part_q == PART_W'(part)) begin
      delta = delta - 1;
    end
    return delta;
  endfunction

  function automatic logic near_quota(input logic [OCC_W+1:0] occ, input logic [QUOTA_W-1:0] quota);
    logic signed [OCC_W+2:0] diff;
    diff = $signed({1'b0, occ}) - $signed((OCC_W + 3)'(quota));
    return diff >= -1 && diff <= 1;
  endfunction

  function automatic logic near_slack(input logic signed [WAY_W+2:0] slack);
    return slack >= -1 && slack <= 1;
  endfunction

  // LEGAL INPUTS
  // One operation reaches T4 in a cycle: a hit or a miss, and an allocation only with a
  // miss. A victim is removed only by an allocation, and one operation removes at most one
  // line per way. The victim choice lets a partition at its quota (as read at T3) replace
  // only its own lines, and an operation whose flags went stale or that follows a boundary
  // is replayed instead of committed.
  int unsigned removed;
  logic [NUM_PARTS-1:0][WAY_W:0] one_line;

  always_comb begin
    one_line = '0;
    one_line[may_dec_part_i] = (WAY_W + 1)'(1);
  end

  always_comb begin
    removed = 32'(occ_dec_valid_i);
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      removed = removed + 32'(occ_dec_count[part]);
    end
  end

  always_comb begin
    assume (!(hit_valid_i && miss_valid_i));
    assume (!occ_inc_valid_i || miss_valid_i);
    assume (!occ_dec_valid_i || occ_inc_valid_i);
    assume (removed <= NUM_WAYS);
    assume (!occ_inc_valid_i || !at_quota_t3_q[miss_part_i]
            || (occ_dec_valid_i && occ_dec_part_i == miss_part_i));
    assume (!(hit_valid_i || miss_valid_i) || !(quota_stale_q || boundary_q));
    // No lookup reaches T4 in the cycle after a configuration load, the first one included
    assume (!(hit_valid_i || miss_valid_i) || !cfg_load_q);
    assume (!(hit_valid_i || miss_valid_i) || miss_part_i == choice_part_q);
    // The largest change that the operation declares covers the change it makes
    assume (!occ_inc_valid_i || may_inc_valid_i);
    assume (!occ_dec_valid_i || (may_inc_valid_i && may_dec_valid_i
                                 && may_dec_part_i == occ_dec_part_i));
    assume (!(occ_inc_valid_i && may_dec_valid_i) || occ_dec_valid_i);
    assume (occ_dec_count == '0 || may_dec_many_i
            || (may_dec_valid_i && !may_inc_valid_i && occ_dec_count == one_line));
    // A partition never holds more lines than the largest slice, and never loses more
    // lines than it holds
    assume (!occ_inc_valid_i || occ_now[miss_part_i] < (OCC_W + 2)'(LINES_MAX));
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      assume (32'(occ_dec_count[part]) + 32'(occ_dec_valid_i && occ_dec_part_i == PART_W'(part))
              <= 32'(occ_now[part]));
    end
    assume (regs_repl_cfg_i.interval_log2 >= INTERVAL_LOG2_W'(INTERVAL_LOG2_MIN));
    assume (regs_repl_cfg_i.interval_log2 <= INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX));
  end

`ifndef LGN_FV_COUNT
  // PROPERTIES
  // The invariants of one partition close by induction without those of the others, so
  // each task checks a range of partitions.
  logic own_victim;

  function automatic logic followed(input logic [PART_W-1:0] part);
    return 32'(part) >= FIRST_PART && 32'(part) <= LAST_PART;
  endfunction

  assign own_victim = occ_dec_valid_i && occ_dec_part_i == miss_part_i;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Allocation never raises a partition's occupancy above its quota
      assert (!occ_inc_valid_i || own_victim || !followed(miss_part_i)
              || occ_now[miss_part_i] < (OCC_W + 2)'(u_part.quota_q[miss_part_i]));
      for (int unsigned part = FIRST_PART; part <= LAST_PART; part++) begin
        assert (u_part.occ_q[part] <= OCC_W'(LINES_MAX));
        assert (occ_now[part] <= (OCC_W + 2)'(LINES_MAX));
        // The registered quota flags agree with the occupancy and quota of the same cycle,
        // and the over-quota flags for the drain with the occupancy before the operation
        assert (at_quota[part] == (u_part.occ_q[part] >= u_part.quota_q[part]));
        assert (over_quota[part] == (u_part.occ_q[part] > u_part.quota_q[part]));
        assert (over_quota_now[part] == (occ_now[part] > (OCC_W + 2)'(u_part.quota_q[part])));
        assert (u_part.at_quota_now[part] == (occ_now[part] >= (OCC_W + 2)'(u_part.quota_q[part]))
                || u_part.quota_q[part] == '0);
        // The change in T5 is the one that the harness registered
        assert ($signed(u_part.occ_change[part]) == delta_of(part));
        // Near the quota the slack with the change in T5 is exact, which the flip test reads
        assert (near_quota(
            occ_now[part], u_part.quota_q[part]
        ) == near_slack(
            u_part.slack_now[part]
        ));
        assert (!near_slack(
            u_part.slack_now[part]
        ) || $signed(
            u_part.slack_now[part]
        ) == $signed(
            {1'b0, occ_now[part]}
        ) - $signed(
            (OCC_W + 3)'(u_part.quota_q[part])
        ));
        assert ($signed(
            u_part.slack_q[part]
        ) == slack_of(
            u_part.occ_q[part], u_part.quota_q[part]
        ));
        assert (at_quota[part] == ($signed(u_part.slack_q[part]) >= 0));
        assert (over_quota[part] == ($signed(u_part.slack_q[part]) >= 1));
        // A thrashing partition alternates its predicted hit-gap between 0 and 1. It
        // thrashes only after an interval of misses alone, which the induction is told.
        assert (!u_part.thrashing_q[part] || phg[part] <= HG_W'(1));
        assert (!u_part.thrashing_q[part] || u_part.miss_only_q[part]);
      end
      // Flags that the choice read and that changed before its lookup are marked stale
      if (started_q && !cfg_load_q) begin
        assert (quota_stale_q || !followed(choice_part_q)
                || (at_quota_t3_q[choice_part_q] == (occ_now[choice_part_q]
                >= (OCC_W + 2)'(u_part.quota_q[choice_part_q])) || u_part.quota_q[choice_part_q] == '0));
        for (int unsigned part = FIRST_PART; part <= LAST_PART; part++) begin
          assert (quota_stale_q
                  || over_quota_t3_q[part] == (occ_now[part] > (OCC_W + 2)'(u_part.quota_q[part])));
        end
      end
      // A drain step allowed to evict finds its partition over its quota at T4
      assert (!drain_evict_q || !followed(choice_part_q)
              || occ_now[choice_part_q] > (OCC_W + 2)'(u_part.quota_q[choice_part_q]));
      assert (!(drain_evict_q && drain_retry_q));
      // The interval counter, with the miss still pending in it, stays within the active
      // interval. The first configuration load finds it at zero, which the induction is told.
      assert ((INTERVAL_LOG2_MAX + 1)'(u_part.miss_count_q) + (INTERVAL_LOG2_MAX + 1)'(
          u_part.miss_pending_q) <= (INTERVAL_LOG2_MAX + 1)'(u_part.interval_limit_q));
      assert (!u_part.cfg_init_q || (u_part.miss_count_q == '0 && !u_part.miss_pending_q));
      assert (u_part.interval_limit_minus_one_q == u_part.interval_limit_q - 1'b1);
    end
  end
`endif

endmodule
