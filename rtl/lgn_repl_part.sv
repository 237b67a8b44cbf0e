// Per-partition replacement state, interval boundary, active configuration and counters.
module lgn_repl_part
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONFIGURATION
    input  lgn_part_cfg_t                               regs_repl_cfg_i,
    input  logic                                        regs_repl_end_interval_i,
    output logic                                        part_aging_miss_o,
    output logic          [NUM_PARTS-1:0][NUM_WAYS-1:0] part_way_mask_o,
    output logic          [NUM_PARTS-1:0]               part_stash_en_o,

    // EVENTS OF THE OPERATION AT T4
    input logic                            hit_valid_i,
    input logic [  PART_W-1:0]             hit_req_part_i,
    input logic [  PART_W-1:0]             hit_owner_i,
    input logic [    HG_W-1:0]             hit_hg_i,
    input logic                            miss_valid_i,
    input logic [  PART_W-1:0]             miss_part_i,
    input logic                            occ_inc_valid_i,
    input logic [  PART_W-1:0]             occ_inc_part_i,
    input logic                            occ_dec_valid_i,
    input logic [  PART_W-1:0]             occ_dec_part_i,
    input logic [NUM_WAYS-1:0]             occ_removed_i,
    input logic [NUM_WAYS-1:0][PART_W-1:0] occ_removed_part_i,

    // LARGEST CHANGE OF THE OPERATION AT T4
    input logic              may_inc_valid_i,
    input logic [PART_W-1:0] may_inc_part_i,
    input logic              may_dec_valid_i,
    input logic [PART_W-1:0] may_dec_part_i,
    input logic              may_dec_many_i,

    // STATE SEEN BY THE VICTIM CHOICE
    input  logic [   PART_W-1:0]           choice_part_t3_i,
    output logic [NUM_PARTS-1:0][HG_W-1:0] part_phg_o,
    output logic [NUM_PARTS-1:0]           part_at_quota_o,
    output logic [NUM_PARTS-1:0]           part_over_quota_o,
    output logic [NUM_PARTS-1:0]           part_over_quota_now_o,
    output logic                           part_quota_stale_q_o,
    output logic                           part_drain_evict_q_o,
    output logic                           part_drain_retry_q_o,
    output logic                           part_boundary_q_o,

    // COUNTER READS
    input  logic                     regs_repl_cnt_valid_i,
    input  lgn_cnt_req_t             regs_repl_cnt_req_i,
    output logic                     repl_regs_cnt_valid_o,
    output logic         [CNT_W-1:0] repl_regs_cnt_value_o
);

  localparam int unsigned MISS_CNT_W = INTERVAL_LOG2_MAX;
  localparam int unsigned OCC_CALC_W = OCC_W + 2;
  localparam int unsigned DELTA_W = WAY_W + 2;  // one cycle's change, -NUM_WAYS-1 to +1
  localparam int unsigned SLACK_W = WAY_W + 2;
  localparam int SLACK_MAX = 2 ** (SLACK_W - 1) - 1;
  localparam int unsigned DIFF_UPPER_W = OCC_W + 2 - SLACK_W;  // difference above the slack
  localparam int unsigned LOW_SUM_W = SLACK_W + 1;  // low bits of a difference with the change

  // ACTIVE CONFIGURATION
  logic                                aging_miss_q;
  logic [ NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask_q;
  logic [ NUM_PARTS-1:0][ QUOTA_W-1:0] quota_q;
  logic [ NUM_PARTS-1:0]               stash_en_q;
  logic                                cfg_init_q;
  logic [MISS_CNT_W-1:0]               interval_limit_q;
  logic [MISS_CNT_W-1:0]               interval_limit_minus_one_q;
  logic [MISS_CNT_W-1:0]               interval_limit_next;
  logic                                boundary;
  logic                                cfg_load;

  always_comb begin
    logic [INTERVAL_LOG2_W-1:0] log2;
    log2 = regs_repl_cfg_i.interval_log2;
    if (log2 > INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX)) begin
      log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX);
    end
    interval_limit_next = MISS_CNT_W'((MISS_CNT_W + 1)'(1) << log2) - MISS_CNT_W'(1);
  end

  assign cfg_load = boundary || cfg_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_miss_q               <= 1'b0;
      way_mask_q                 <= '0;
      quota_q                    <= '0;
      stash_en_q                 <= '0;
      interval_limit_q           <= '0;
      interval_limit_minus_one_q <= '1;
      cfg_init_q                 <= 1'b1;
    end else begin
      if (cfg_load) begin
        aging_miss_q               <= regs_repl_cfg_i.aging_miss;
        way_mask_q                 <= regs_repl_cfg_i.way_mask;
        quota_q                    <= regs_repl_cfg_i.quota;
        stash_en_q                 <= regs_repl_cfg_i.stash_en;
        interval_limit_q           <= interval_limit_next;
        interval_limit_minus_one_q <= interval_limit_next - MISS_CNT_W'(1);
      end
      if (cfg_init_q) begin
        cfg_init_q <= 1'b0;
      end
    end
  end

  assign part_aging_miss_o = aging_miss_q;
  assign part_way_mask_o   = way_mask_q;
  assign part_stash_en_o   = stash_en_q;

  // INTERVAL COUNTER
  // A miss is added to the count in the cycle after its strobe, because the strobe comes
  // late from the T4 outcome and must not reach the count's carry chain. The boundary
  // compares against the count with the pending miss, so it falls in the cycle of the miss.
  logic [MISS_CNT_W-1:0] miss_count_q;
  logic                  miss_pending_q;
  logic                  miss_count_last;

  assign miss_count_last = miss_pending_q ? miss_count_q == interval_limit_minus_one_q
                                          : miss_count_q == interval_limit_q;
  assign boundary = regs_repl_end_interval_i || (miss_valid_i && miss_count_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_count_q   <= '0;
      miss_pending_q <= 1'b0;
    end else begin
      if (boundary || miss_pending_q) begin
        miss_count_q <= boundary ? '0 : miss_count_q + MISS_CNT_W'(1);
      end
      miss_pending_q <= miss_valid_i && !boundary;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_boundary_q_o <= 1'b0;
    end else begin
      part_boundary_q_o <= boundary;
    end
  end

  // HIT-GAP LEARNING AND BOUNDARY UPDATE
  logic [NUM_PARTS-1:0][HG_W-1:0] phg_q;
  logic [NUM_PARTS-1:0][HG_W-1:0] sphg_q;
  logic [NUM_PARTS-1:0]           hit_flag_q;
  logic [NUM_PARTS-1:0]           miss_flag_q;
  logic [NUM_PARTS-1:0]           miss_only_q;  // previous interval had misses and no hits
  logic [NUM_PARTS-1:0]           thrashing_q;
  logic [NUM_PARTS-1:0]           phase_q;

  logic [NUM_PARTS-1:0][HG_W-1:0] phg_next;
  logic [NUM_PARTS-1:0][HG_W-1:0] sphg_next;
  logic [NUM_PARTS-1:0]           hit_flag_next;
  logic [NUM_PARTS-1:0]           miss_flag_next;
  logic [NUM_PARTS-1:0]           miss_only_next;
  logic [NUM_PARTS-1:0]           thrashing_next;
  logic [NUM_PARTS-1:0]           phase_next;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic [HG_W-1:0] sphg_post;
      logic            hit_post;
      logic            miss_post;

      // This operation's own hit and miss belong to the ending interval
      sphg_post = sphg_q[part];
      hit_post  = hit_flag_q[part];
      miss_post = miss_flag_q[part];
      if (hit_valid_i && hit_owner_i == PART_W'(part)) begin
        hit_post = 1'b1;
        if (hit_hg_i > sphg_q[part]) begin
          sphg_post = hit_hg_i;
        end
      end
      if (miss_valid_i && miss_part_i == PART_W'(part)) begin
        miss_post = 1'b1;
      end

      phg_next[part]       = phg_q[part];
      miss_only_next[part] = miss_only_q[part];
      thrashing_next[part] = thrashing_q[part];
      phase_next[part]     = phase_q[part];
      sphg_next[part]      = sphg_post;
      hit_flag_next[part]  = hit_post;
      miss_flag_next[part] = miss_post;

      if (boundary) begin
        if (hit_post) begin
          phg_next[part] = (sphg_post == HG_W'(HG_MAX)) ? HG_W'(HG_MAX) : sphg_post + HG_W'(1);
          miss_only_next[part] = 1'b0;
          thrashing_next[part] = 1'b0;
          phase_next[part] = 1'b0;
        end else if (miss_post && !miss_only_q[part]) begin
          phg_next[part]       = HG_W'(HG_MAX);
          miss_only_next[part] = 1'b1;
        end else if (miss_post) begin
          phg_next[part]       = HG_W'(phase_q[part]);
          thrashing_next[part] = 1'b1;
          phase_next[part]     = !phase_q[part];
        end
        sphg_next[part]      = '0;
        hit_flag_next[part]  = 1'b0;
        miss_flag_next[part] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        phg_q[part] <= HG_W'(HG_MAX);
      end
      sphg_q      <= '0;
      hit_flag_q  <= '0;
      miss_flag_q <= '0;
      miss_only_q <= '0;
      thrashing_q <= '0;
      phase_q     <= '0;
    end else if (boundary || hit_valid_i || miss_valid_i) begin
      phg_q       <= phg_next;
      sphg_q      <= sphg_next;
      hit_flag_q  <= hit_flag_next;
      miss_flag_q <= miss_flag_next;
      miss_only_q <= miss_only_next;
      thrashing_q <= thrashing_next;
      phase_q     <= phase_next;
    end
  end

  assign part_phg_o = phg_q;

  // OCCUPANCY CHANGES AT T5
  // The T4 changes settle after the tag outcome, so they are registered as they arrive: the
  // net of the increment and the victim's decrement per partition, and every removed line
  // with its partition. The lines are counted per partition in the T5 cycle.
  logic [NUM_PARTS-1:0][        1:0] occ_delta;
  logic [NUM_PARTS-1:0][        1:0] occ_delta_q;
  logic [ NUM_WAYS-1:0]              removed_q;
  logic [ NUM_WAYS-1:0][ PART_W-1:0] removed_part_q;
  logic [NUM_PARTS-1:0][    WAY_W:0] removed_count;
  logic [NUM_PARTS-1:0][DELTA_W-1:0] occ_change;

  function automatic logic [WAY_W:0] count_lines(input logic [NUM_WAYS-1:0] lines);
    logic [NUM_WAYS-1:0][WAY_W:0] sum;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      sum[way] = (WAY_W + 1)'(lines[way]);
    end
    for (int unsigned width = NUM_WAYS / 2; width > 0; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        sum[index] = sum[2*index] + sum[2*index+1];
      end
    end
    return sum[0];
  endfunction

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic inc;
      logic dec;
      inc = occ_inc_valid_i && occ_inc_part_i == PART_W'(part);
      dec = occ_dec_valid_i && occ_dec_part_i == PART_W'(part);
      occ_delta[part] = 2'(inc) - 2'(dec);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_delta_q    <= '0;
      removed_q      <= '0;
      removed_part_q <= '0;
    end else begin
      occ_delta_q    <= occ_delta;
      removed_q      <= occ_removed_i;
      removed_part_q <= occ_removed_part_i;
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic [NUM_WAYS-1:0] lines;
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        lines[way] = removed_q[way] && removed_part_q[way] == PART_W'(part);
      end
      removed_count[part] = count_lines(lines);
      occ_change[part] = DELTA_W'($signed(occ_delta_q[part])) - DELTA_W'(removed_count[part]);
    end
  end

  // OCCUPANCY
  logic [NUM_PARTS-1:0][OCC_W-1:0] occ_q;
  logic [NUM_PARTS-1:0][OCC_W-1:0] occ_next;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic signed [OCC_CALC_W-1:0] sum;
      sum = $signed({2'b00, occ_q[part]}) + OCC_CALC_W'($signed(occ_change[part]));
      if (sum < 0) begin
        occ_next[part] = '0;
      end else if (sum > $signed(OCC_CALC_W'({OCC_W{1'b1}}))) begin
        occ_next[part] = '1;
      end else begin
        occ_next[part] = OCC_W'(sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (occ_change[part] != '0) begin
          occ_q[part] <= occ_next[part];
        end
      end
    end
  end

  // QUOTA STATUS
  // The flags and the slack (occupancy minus quota, saturated) are registered beside occ_q
  // and always agree with occ_q and quota_q. They are formed against both the active and
  // the pending quota, so the boundary only selects.
  typedef struct packed {
    logic [SLACK_W-1:0] slack;
    logic               at_quota;
    logic               over_quota;
  } quota_status_t;

  // Upper part of a difference, above the bits that the slack keeps
  typedef struct packed {
    logic above_one;
    logic one;
    logic zero;
    logic minus_one;
    logic minus_two;
  } diff_upper_t;

  logic [NUM_PARTS-1:0][SLACK_W-1:0] slack_q;
  logic [NUM_PARTS-1:0][SLACK_W-1:0] slack_next;
  logic [NUM_PARTS-1:0]              at_quota_q;
  logic [NUM_PARTS-1:0]              over_quota_q;
  logic [NUM_PARTS-1:0]              at_quota_next;
  logic [NUM_PARTS-1:0]              over_quota_next;

  function automatic logic [SLACK_W-1:0] saturate_slack(input logic signed [OCC_W:0] diff);
    if (diff > $signed((OCC_W + 1)'(SLACK_MAX))) begin
      return SLACK_W'(SLACK_MAX);
    end else if (diff < -$signed((OCC_W + 1)'(SLACK_MAX + 1))) begin
      return SLACK_W'(-(SLACK_MAX + 1));
    end
    return SLACK_W'(diff);
  endfunction

  function automatic quota_status_t status_of(input logic signed [OCC_W:0] diff);
    quota_status_t status;
    status.slack      = saturate_slack(diff);
    status.at_quota   = diff >= 0;
    status.over_quota = diff > 0;
    return status;
  endfunction

  function automatic diff_upper_t upper_of(input logic signed [DIFF_UPPER_W-1:0] upper);
    diff_upper_t flags;
    flags.above_one = upper > $signed(DIFF_UPPER_W'(1));
    flags.one       = upper == DIFF_UPPER_W'(1);
    flags.zero      = upper == '0;
    flags.minus_one = upper == '1;
    flags.minus_two = upper == -$signed(DIFF_UPPER_W'(2));
    return flags;
  endfunction

  // Status of a difference whose low bits have taken the change. The change moves the upper
  // part by one at most, so the carry out of the low sum only selects between flags of the
  // upper part formed from flops.
  function automatic quota_status_t status_after(input diff_upper_t upper,
                                                 input logic signed [LOW_SUM_W-1:0] low_sum);
    logic          borrow;
    logic          carry;
    logic          top;
    logic          zero;
    logic          minus_one;
    quota_status_t status;
    borrow = low_sum[LOW_SUM_W-1];
    carry  = !low_sum[LOW_SUM_W-1] && low_sum[LOW_SUM_W-2];
    if (borrow) begin
      top       = upper.above_one;
      zero      = upper.one;
      minus_one = upper.zero;
    end else if (carry) begin
      top       = upper.above_one || upper.one || upper.zero;
      zero      = upper.minus_one;
      minus_one = upper.minus_two;
    end else begin
      top       = upper.above_one || upper.one;
      zero      = upper.zero;
      minus_one = upper.minus_one;
    end
    if (top) begin
      status.slack = SLACK_W'(SLACK_MAX);
    end else if (zero) begin
      status.slack = {1'b0, low_sum[SLACK_W-2:0]};
    end else if (minus_one) begin
      status.slack = {1'b1, low_sum[SLACK_W-2:0]};
    end else begin
      status.slack = SLACK_W'(-(SLACK_MAX + 1));
    end
    status.at_quota   = top || zero;
    status.over_quota = top || (zero && low_sum[SLACK_W-2:0] != '0);
    return status;
  endfunction

  // The difference is formed from occ_q beside the count of removed lines and takes the
  // same change as the occupancy. Only small sums of the low bits wait for the count.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic signed   [      OCC_W:0] diff_active;
      logic signed   [      OCC_W:0] diff_pending;
      logic signed   [LOW_SUM_W-1:0] delta;
      logic signed   [LOW_SUM_W-1:0] low_active;
      logic signed   [LOW_SUM_W-1:0] low_pending;
      logic signed   [LOW_SUM_W-1:0] low_occ;
      logic                          occ_floor;
      logic                          occ_full;
      quota_status_t                 status_active;
      quota_status_t                 status_pending;

      // Terms from flops
      diff_active = $signed({1'b0, occ_q[part]}) - $signed({1'b0, quota_q[part]});
      diff_pending = $signed({1'b0, occ_q[part]}) - $signed({1'b0, regs_repl_cfg_i.quota[part]});
      delta = LOW_SUM_W'($signed(occ_delta_q[part]));
      low_active = LOW_SUM_W'(diff_active[SLACK_W-2:0]) + delta;
      low_pending = LOW_SUM_W'(diff_pending[SLACK_W-2:0]) + delta;
      low_occ = LOW_SUM_W'(occ_q[part][SLACK_W-2:0]) + delta;

      // Low sums with the removed lines
      low_active = low_active - LOW_SUM_W'(removed_count[part]);
      low_pending = low_pending - LOW_SUM_W'(removed_count[part]);
      low_occ = low_occ - LOW_SUM_W'(removed_count[part]);

      // The occupancy saturates at zero and at its maximum as occ_next does
      occ_floor = occ_q[part][OCC_W-1:SLACK_W-1] == '0 && low_occ[LOW_SUM_W-1];
      occ_full = occ_q[part] == '1 && occ_delta_q[part] == 2'd1 && removed_count[part] == '0;

      if (occ_floor) begin
        status_active  = status_of(-$signed({1'b0, quota_q[part]}));
        status_pending = status_of(-$signed({1'b0, regs_repl_cfg_i.quota[part]}));
      end else if (occ_full) begin
        status_active  = status_of(diff_active);
        status_pending = status_of(diff_pending);
      end else begin
        status_active  = status_after(upper_of(diff_active[OCC_W:SLACK_W-1]), low_active);
        status_pending = status_after(upper_of(diff_pending[OCC_W:SLACK_W-1]), low_pending);
      end

      if (cfg_load) begin
        slack_next[part]      = status_pending.slack;
        at_quota_next[part]   = status_pending.at_quota;
        over_quota_next[part] = status_pending.over_quota;
      end else begin
        slack_next[part]      = status_active.slack;
        at_quota_next[part]   = status_active.at_quota;
        over_quota_next[part] = status_active.over_quota;
      end
    end
  end

  // Out of reset every occupancy and quota is zero, which is at quota and not over it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q      <= '0;
      at_quota_q   <= '1;
      over_quota_q <= '0;
    end else begin
      slack_q      <= slack_next;
      at_quota_q   <= at_quota_next;
      over_quota_q <= over_quota_next;
    end
  end

  // QUOTA STATUS WITH THE CHANGE IN T5
  // These are the flags after every lookup up to the previous cycle. The slack covers the
  // largest decrement of one cycle, so the small sum below gives the same answer as a full
  // compare of the clamped occupancy. A quota of zero is always reached.
  logic [NUM_PARTS-1:0][SLACK_W:0] slack_now;
  logic [NUM_PARTS-1:0]            at_quota_now;
  logic [NUM_PARTS-1:0]            over_quota_now;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      slack_now[part] = $signed({slack_q[part][SLACK_W-1], slack_q[part]}) +
          $signed({occ_change[part][DELTA_W-1], occ_change[part]});
      at_quota_now[part] = !slack_now[part][SLACK_W] || quota_q[part] == '0;
      over_quota_now[part] = !slack_now[part][SLACK_W] && slack_now[part] != '0;
    end
  end

  // QUOTA REPLAY AT T3
  // The victim choice now at T3 reads the registered flags, which miss the lookups now at
  // T4 and T5. The lookup is stale when the flags after the one at T5 differ from them in
  // its own at-quota flag or any over-quota flag, or when the largest change the operation
  // at T4 can make flips one of those flags. The result is registered for T4.
  logic [NUM_PARTS-1:0] at_flip;
  logic [NUM_PARTS-1:0] over_flip;
  logic [NUM_PARTS-1:0] last_over_lost;  // the operation at T4 may take the slack from 1 to 0
  logic                 quota_stale;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic inc;
      logic dec;
      logic slack_minus_one;
      logic slack_zero;
      logic slack_one;
      inc = may_inc_valid_i && may_inc_part_i == PART_W'(part)
          && !(may_dec_valid_i && may_dec_part_i == PART_W'(part));
      dec = may_dec_valid_i && may_dec_part_i == PART_W'(part)
          && !(may_inc_valid_i && may_inc_part_i == PART_W'(part));
      slack_minus_one = slack_now[part] == '1;
      slack_zero = slack_now[part] == '0;
      slack_one = slack_now[part] == (SLACK_W + 1)'(1);
      at_flip[part] = (inc && slack_minus_one) || (dec && slack_zero && quota_q[part] != '0);
      over_flip[part] = (inc && slack_zero) || (dec && slack_one);
      last_over_lost[part] = dec && slack_one;
    end
  end

  assign quota_stale = at_quota_q[choice_part_t3_i] != at_quota_now[choice_part_t3_i]
                    || over_quota_q != over_quota_now
                    || at_flip[choice_part_t3_i] || over_flip != '0 || may_dec_many_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_quota_stale_q_o <= 1'b0;
    end else begin
      part_quota_stale_q_o <= quota_stale;
    end
  end

  // DRAIN DECISION AT T3
  // A drain step evicts at T4 only if its partition stays over its quota after the
  // largest change of the operation now at T4. Where that change may take the partition
  // to its quota, or the interval may end, the step is revisited instead.
  logic drain_over;
  logic drain_risk;

  assign drain_over = over_quota_now[choice_part_t3_i];
  assign drain_risk = last_over_lost[choice_part_t3_i] || may_dec_many_i || cfg_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_drain_evict_q_o <= 1'b0;
      part_drain_retry_q_o <= 1'b0;
    end else begin
      part_drain_evict_q_o <= drain_over && !drain_risk;
      part_drain_retry_q_o <= drain_over && drain_risk;
    end
  end

  assign part_at_quota_o = at_quota_q;
  assign part_over_quota_o = over_quota_q;
  assign part_over_quota_now_o = over_quota_now;

  // HIT AND MISS COUNTERS
  logic [NUM_PARTS-1:0][CNT_W-1:0] hit_count_q;
  logic [NUM_PARTS-1:0][CNT_W-1:0] miss_count_part_q;
  logic                            hit_inc_q;
  logic [   PART_W-1:0]            hit_inc_part_q;
  logic                            miss_inc_q;
  logic [   PART_W-1:0]            miss_inc_part_q;
  logic [    CNT_W-1:0]            hit_count_sum;
  logic [    CNT_W-1:0]            miss_count_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_inc_q       <= 1'b0;
      hit_inc_part_q  <= '0;
      miss_inc_q      <= 1'b0;
      miss_inc_part_q <= '0;
    end else begin
      hit_inc_q  <= hit_valid_i;
      miss_inc_q <= miss_valid_i;
      if (hit_valid_i) begin
        hit_inc_part_q <= hit_req_part_i;
      end
      if (miss_valid_i) begin
        miss_inc_part_q <= miss_part_i;
      end
    end
  end

  assign hit_count_sum  = hit_count_q[hit_inc_part_q] + CNT_W'(1);
  assign miss_count_sum = miss_count_part_q[miss_inc_part_q] + CNT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count_q       <= '0;
      miss_count_part_q <= '0;
    end else begin
      if (hit_inc_q) begin
        hit_count_q[hit_inc_part_q] <= hit_count_sum;
      end
      if (miss_inc_q) begin
        miss_count_part_q[miss_inc_part_q] <= miss_count_sum;
      end
    end
  end

  // COUNTER READ
  logic                     cnt_req_q;
  lgn_cnt_req_t             cnt_req_data_q;
  logic                     cnt_rsp_q;
  logic         [CNT_W-1:0] cnt_value_q;
  logic         [CNT_W-1:0] cnt_value;

  always_comb begin
    unique case (cnt_req_data_q.kind)
      CNT_HIT:  cnt_value = hit_count_q[cnt_req_data_q.part];
      CNT_MISS: cnt_value = miss_count_part_q[cnt_req_data_q.part];
      CNT_OCC:  cnt_value = CNT_W'(occ_q[cnt_req_data_q.part]);
      default:  cnt_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_req_q      <= 1'b0;
      cnt_req_data_q <= '0;
      cnt_rsp_q      <= 1'b0;
      cnt_value_q    <= '0;
    end else begin
      cnt_req_q <= regs_repl_cnt_valid_i;
      cnt_rsp_q <= cnt_req_q;
      if (regs_repl_cnt_valid_i) begin
        cnt_req_data_q <= regs_repl_cnt_req_i;
      end
      if (cnt_req_q) begin
        cnt_value_q <= cnt_value;
      end
    end
  end

  assign repl_regs_cnt_valid_o = cnt_rsp_q;
  assign repl_regs_cnt_value_o = cnt_value_q;

endmodule
