package lgn_repl_model_pkg;
  import lgn_pkg::*;

  typedef enum int {
    REPL_HIT,
    REPL_MISS,
    REPL_NO_ALLOC,
    REPL_SET_WAIT,
    REPL_REPLAY  // every eligible way that is not busy is uncorrectable
  } repl_outcome_e;

  typedef enum int {
    RULE_NONE,
    RULE_INVALID,
    RULE_OVER_QUOTA,
    RULE_EXPIRED,
    RULE_LEAST_LIFE,
    RULE_SAFE  // parity fallback
  } repl_rule_e;

  typedef struct {
    int unsigned set;
    logic [PART_W-1:0] part;
    lgn_kind_e kind;
    bit hit;
    logic [WAY_W-1:0] hit_way;
    logic [NUM_WAYS-1:0] busy;  // ways with an allocation in flight
    logic [NUM_WAYS-1:0] uncorrectable;  // tag entries that failed SECDED
    bit parity_error;  // the set's stored row fails parity
  } repl_op_t;

  typedef struct {
    repl_outcome_e outcome;
    repl_rule_e rule;
    logic [WAY_W-1:0] way;  // hit way or victim way
    bit victim_valid;
    logic [PART_W-1:0] victim_part;
    logic [NUM_WAYS-1:0] eligible;
    bit interval_end;  // this op was the last of its interval
  } repl_result_t;

  typedef struct {
    bit valid;
    logic [HG_W-1:0] hg;
    logic [PART_W-1:0] part;
  } repl_way_t;

  typedef struct {
    logic [HG_W-1:0] phg;
    logic [HG_W-1:0] sphg;
    bit hit_flag;
    bit access_flag;
    bit miss_flag;
    bit no_hit_last;  // the last interval with accesses ended without a hit
    bit thrashing;
    bit phase;
    int unsigned occupancy;
  } repl_part_t;

  // Line-level outcome for the top-level scoreboard
  typedef struct {
    repl_result_t result;
    logic [LINE_ADDR_W-1:0] victim_line;
    bit victim_dirty;
  } repl_request_t;

  localparam logic [HG_W-1:0] PHG_RESET = HG_W'(HG_MAX);
  localparam int unsigned OCC_MAX = (1 << OCC_W) - 1;

  function automatic lgn_part_cfg_t repl_default_cfg();
    lgn_part_cfg_t cfg;
    cfg.aging_miss = 1'b0;
    cfg.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.way_mask[p] = '1;
      cfg.quota[p] = '1;
    end
    cfg.stash_en = '0;
    return cfg;
  endfunction

  class lgn_repl_model;
    int unsigned sets;
    int unsigned set_bits;
    int unsigned slice;

    lgn_part_cfg_t active;
    lgn_part_cfg_t pending;
    int unsigned interval_misses;
    int unsigned intervals;

    repl_way_t ways[];  // index set * NUM_WAYS + way
    logic [PART_W-1:0] recency[];  // index set * NUM_PARTS + position, position 0 most recent
    repl_part_t parts[NUM_PARTS];

    // Tag side, used by request() only
    logic [LINE_ADDR_W-1:0] lines[];
    bit dirty[];

    // Statistics per accessing partition
    longint unsigned hit_count[NUM_PARTS];
    longint unsigned miss_count[NUM_PARTS];

    function new(int unsigned num_sets = DEFAULT_SETS, int unsigned slice_index = 0);
      sets = num_sets;
      set_bits = $clog2(num_sets);
      slice = slice_index;
      ways = new[sets * NUM_WAYS];
      recency = new[sets * NUM_PARTS];
      lines = new[sets * NUM_WAYS];
      dirty = new[sets * NUM_WAYS];
      reset(repl_default_cfg());
    endfunction

    // RESET
    function void reset(lgn_part_cfg_t cfg);
      active = cfg;
      pending = cfg;
      interval_misses = 0;
      intervals = 0;
      for (int unsigned s = 0; s < sets; s++) sweep_set(s);
      for (int p = 0; p < NUM_PARTS; p++) begin
        parts[p] = '{phg: PHG_RESET, default: '0};
        hit_count[p] = 0;
        miss_count[p] = 0;
      end
    endfunction

    function void sweep_set(int unsigned set);
      for (int w = 0; w < NUM_WAYS; w++) begin
        ways[set*NUM_WAYS+w]  = '{valid: 1'b0, hg: '0, part: '0};
        lines[set*NUM_WAYS+w] = '0;
        dirty[set*NUM_WAYS+w] = 1'b0;
      end
      reset_recency(set);
    endfunction

    function void reset_recency(int unsigned set);
      for (int position = 0; position < NUM_PARTS; position++) begin
        recency[set*NUM_PARTS+position] = PART_W'(position);
      end
    endfunction

    // CONFIGURATION
    function void write_pending(lgn_part_cfg_t cfg);
      pending = cfg;
    endfunction

    // STATE ACCESS
    function repl_way_t way_state(int unsigned set, int unsigned way);
      return ways[set*NUM_WAYS+way];
    endfunction

    function logic [PART_W-1:0] recency_at(int unsigned set, int unsigned position);
      return recency[set*NUM_PARTS+position];
    endfunction

    function int unsigned recency_position(int unsigned set, logic [PART_W-1:0] part);
      for (int position = 0; position < NUM_PARTS; position++) begin
        if (recency[set*NUM_PARTS+position] == part) return position;
      end
      $fatal(1, "slice %0d set %0d: recency list has no partition %0d", slice, set, part);
      return 0;
    endfunction

    function bit is_monitor(int unsigned set, logic [PART_W-1:0] part);
      return is_monitor_set(32'(set), set_bits) && (monitor_part(set[8:0]) == part);
    endfunction

    function int unsigned effective_phg(int unsigned set, logic [PART_W-1:0] part);
      return is_monitor(set, part) ? HG_MAX : int'(parts[part].phg);
    endfunction

    function bit at_quota(logic [PART_W-1:0] part);
      return parts[part].occupancy >= int'(active.quota[part]);
    endfunction

    function bit over_quota(logic [PART_W-1:0] part);
      return parts[part].occupancy > int'(active.quota[part]);
    endfunction

    function bit allocates(lgn_kind_e kind, logic [PART_W-1:0] part);
      if (kind == KIND_STASH) return active.stash_en[part];
      return kind != KIND_MAINT;
    endfunction

    // VICTIM CHOICE
    function logic [NUM_WAYS-1:0] eligible_ways(int unsigned set, logic [PART_W-1:0] part);
      logic [NUM_WAYS-1:0] eligible;
      eligible = active.way_mask[part];
      if (at_quota(part)) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          repl_way_t entry = ways[set*NUM_WAYS+w];
          if (!(entry.valid && entry.part == part)) eligible[w] = 1'b0;
        end
      end
      return eligible;
    endfunction

    // Smaller key wins: least remaining life, then least recent owner, then lowest way.
    function bit precedes(int unsigned set, int unsigned way_a, int unsigned way_b);
      repl_way_t a = ways[set*NUM_WAYS+way_a];
      repl_way_t b = ways[set*NUM_WAYS+way_b];
      int life_a = int'(effective_phg(set, a.part)) - int'(a.hg);
      int life_b = int'(effective_phg(set, b.part)) - int'(b.hg);
      int unsigned position_a = recency_position(set, a.part);
      int unsigned position_b = recency_position(set, b.part);
      if (life_a != life_b) return life_a < life_b;
      if (position_a != position_b) return position_a > position_b;
      return way_a < way_b;
    endfunction

    function int best_of(int unsigned set, logic [NUM_WAYS-1:0] group);
      int best = -1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (!group[w]) continue;
        if (best < 0 || precedes(set, w, best)) best = w;
      end
      return best;
    endfunction

    function void choose_victim(int unsigned set, logic [NUM_WAYS-1:0] candidates, output int way,
                                output repl_rule_e rule);
      logic [NUM_WAYS-1:0] invalid_ways = '0;
      logic [NUM_WAYS-1:0] over_ways = '0;
      logic [NUM_WAYS-1:0] expired_ways = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        repl_way_t entry = ways[set*NUM_WAYS+w];
        if (!candidates[w]) continue;
        if (!entry.valid) invalid_ways[w] = 1'b1;
        else begin
          if (over_quota(entry.part)) over_ways[w] = 1'b1;
          if (int'(entry.hg) > int'(effective_phg(set, entry.part))) expired_ways[w] = 1'b1;
        end
      end

      if (invalid_ways != 0) begin
        rule = RULE_INVALID;
        for (way = 0; way < NUM_WAYS; way++) if (invalid_ways[way]) break;
      end else if (over_ways != 0) begin
        rule = RULE_OVER_QUOTA;
        way  = best_of(set, over_ways);
      end else if (expired_ways != 0) begin
        rule = RULE_EXPIRED;
        way  = best_of(set, expired_ways);
      end else begin
        rule = RULE_LEAST_LIFE;
        way  = best_of(set, candidates);
      end
    endfunction

    // The victim a miss by part would take now, with other's PHG taken as phg. Directed
    // tests use it to show that a wrong PHG would change the victim.
    function int victim_with_phg(int unsigned set, logic [PART_W-1:0] part,
                                 logic [PART_W-1:0] other, logic [HG_W-1:0] phg);
      logic [HG_W-1:0] saved = parts[other].phg;
      logic [NUM_WAYS-1:0] candidates = eligible_ways(set, part);
      repl_rule_e rule;
      int way = -1;
      parts[other].phg = phg;
      if (candidates != 0) choose_victim(set, candidates, way, rule);
      parts[other].phg = saved;
      return way;
    endfunction

    function logic [LINE_ADDR_W-1:0] line_at(int unsigned set, int unsigned way);
      return lines[set*NUM_WAYS+way];
    endfunction

    // PARITY FALLBACK
    // The row is rebuilt from the tag side, which the model holds as its own valid and owner
    // fields, so only HG and the recency list are lost.
    function void rebuild_set(int unsigned set);
      for (int w = 0; w < NUM_WAYS; w++) ways[set*NUM_WAYS+w].hg = '0;
      reset_recency(set);
    endfunction

    function int safe_victim(logic [NUM_WAYS-1:0] candidates, int unsigned set);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (candidates[w] && !ways[set*NUM_WAYS+w].valid) return w;
      end
      for (int w = 0; w < NUM_WAYS; w++) if (candidates[w]) return w;
      return -1;
    endfunction

    // UPDATE HELPERS
    function void age_lines(int unsigned set, logic [PART_W-1:0] part, int skip_way);
      for (int w = 0; w < NUM_WAYS; w++) begin
        repl_way_t entry = ways[set*NUM_WAYS+w];
        if (w == skip_way || !entry.valid || entry.part != part) continue;
        if (entry.hg != HG_W'(HG_MAX)) ways[set*NUM_WAYS+w].hg = entry.hg + 1'b1;
      end
    endfunction

    function void touch_recency(int unsigned set, logic [PART_W-1:0] part);
      int unsigned position = recency_position(set, part);
      for (int i = int'(position); i > 0; i--) begin
        recency[set*NUM_PARTS+i] = recency[set*NUM_PARTS+i-1];
      end
      recency[set*NUM_PARTS] = part;
    endfunction

    function void learn(logic [PART_W-1:0] owner, logic [HG_W-1:0] gap);
      parts[owner].hit_flag = 1'b1;
      if (gap > parts[owner].sphg) parts[owner].sphg = gap;
    endfunction

    // OPERATION
    // The state and the interval are updated as the design does after T4. An op that ends the
    // interval sees the old values, and the boundary is applied before this call returns. With
    // commit clear the result is computed and nothing but error recovery changes, as for an op
    // that the tag pipeline overrides.
    function repl_result_t access (repl_op_t op, bit commit = 1'b1);
      repl_result_t result;
      logic [PART_W-1:0] part = op.part;
      int unsigned base = op.set * NUM_WAYS;
      bit miss_mode = active.aging_miss;
      logic [NUM_WAYS-1:0] candidates;
      int victim = -1;
      repl_rule_e rule = RULE_NONE;

      result = '{outcome: REPL_HIT, rule: RULE_NONE, default: '0};
      if (op.parity_error) rebuild_set(op.set);

      // Outcome
      if (op.hit) begin
        result.way = op.hit_way;
      end else begin
        result.eligible = eligible_ways(op.set, part);
        if (!allocates(op.kind, part)) result.eligible = '0;
        candidates = result.eligible & ~op.busy & ~op.uncorrectable;
        if (result.eligible == 0) begin
          result.outcome = REPL_NO_ALLOC;
        end else if (candidates != 0) begin
          if (op.parity_error) begin
            victim = safe_victim(candidates, op.set);
            rule   = RULE_SAFE;
          end else begin
            choose_victim(op.set, candidates, victim, rule);
          end
          result.outcome = REPL_MISS;
          result.rule = rule;
          result.way = WAY_W'(victim);
          result.victim_valid = ways[base+victim].valid;
          result.victim_part = ways[base+victim].part;
        end else if ((result.eligible & op.busy) != 0) begin
          result.outcome = REPL_SET_WAIT;
        end else begin
          result.outcome = REPL_REPLAY;
        end
      end

      // Uncorrectable tag entries
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (op.uncorrectable[w] && !op.busy[w]) invalidate(op.set, w);
      end

      if (!commit) return result;

      // Hit
      if (op.hit) begin
        repl_way_t entry = ways[base+op.hit_way];
        if (!op.parity_error) learn(entry.part, entry.hg);
        else parts[entry.part].hit_flag = 1'b1;
        if (entry.part == part) ways[base+op.hit_way].hg = '0;
        if (!miss_mode) age_lines(op.set, part, int'(op.hit_way));
        touch_recency(op.set, part);
        parts[part].access_flag = 1'b1;
        hit_count[part]++;
        return result;
      end

      if (result.outcome != REPL_MISS && result.outcome != REPL_NO_ALLOC) return result;

      // Miss
      if (result.outcome == REPL_MISS) begin
        if (result.victim_valid && parts[result.victim_part].occupancy != 0) begin
          parts[result.victim_part].occupancy--;
        end
        if (parts[part].occupancy != OCC_MAX) parts[part].occupancy++;
        age_lines(op.set, part, victim);
        ways[base+victim] = '{valid: 1'b1, hg: '0, part: part};
      end else begin
        age_lines(op.set, part, -1);
      end
      touch_recency(op.set, part);
      parts[part].access_flag = 1'b1;
      parts[part].miss_flag   = 1'b1;
      miss_count[part]++;

      interval_misses++;
      if (interval_misses >= (1 << active.interval_log2)) begin
        result.interval_end = 1'b1;
        end_interval();
      end
      return result;
    endfunction

    // INTERVAL BOUNDARY
    function void end_interval();
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (parts[p].hit_flag) begin
          parts[p].phg = (parts[p].sphg == HG_W'(HG_MAX)) ? HG_W'(HG_MAX) : parts[p].sphg + 1'b1;
          parts[p].no_hit_last = 1'b0;
          parts[p].thrashing = 1'b0;
          parts[p].phase = 1'b0;
        end else if (parts[p].miss_flag) begin
          if (!parts[p].no_hit_last) begin
            parts[p].phg = HG_W'(HG_MAX);
            parts[p].no_hit_last = 1'b1;
          end else begin
            parts[p].phase = parts[p].thrashing ? !parts[p].phase : 1'b0;
            parts[p].thrashing = 1'b1;
            parts[p].phg = HG_W'(parts[p].phase);
          end
        end
        parts[p].sphg = '0;
        parts[p].hit_flag = 1'b0;
        parts[p].access_flag = 1'b0;
        parts[p].miss_flag = 1'b0;
      end
      active = pending;
      interval_misses = 0;
      intervals++;
    endfunction

    // MAINTENANCE AND ERRORS
    // Invalidation by maintenance, a failed fill or an uncorrectable tag entry
    function void invalidate(int unsigned set, int unsigned way);
      int unsigned index = set * NUM_WAYS + way;
      if (ways[index].valid && parts[ways[index].part].occupancy != 0) begin
        parts[ways[index].part].occupancy--;
      end
      ways[index].valid = 1'b0;
      dirty[index] = 1'b0;
    endfunction

    function void clean(int unsigned set, int unsigned way);
      dirty[set*NUM_WAYS+way] = 1'b0;
    endfunction

    // LINE-LEVEL REQUEST
    function int unsigned set_of(logic [LINE_ADDR_W-1:0] line);
      return int'(line[31:0]) & (sets - 1);
    endfunction

    function int lookup(logic [LINE_ADDR_W-1:0] line);
      int unsigned set = set_of(line);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (ways[set*NUM_WAYS+w].valid && lines[set*NUM_WAYS+w] == line) return w;
      end
      return -1;
    endfunction

    function repl_request_t request(logic [LINE_ADDR_W-1:0] line, logic [PART_W-1:0] part,
                                    lgn_kind_e kind, logic [NUM_WAYS-1:0] busy = '0,
                                    bit parity_error = 1'b0);
      repl_request_t answer;
      repl_op_t op;
      int hit_way = lookup(line);
      int unsigned index;

      op.set = set_of(line);
      op.part = part;
      op.kind = kind;
      op.hit = hit_way >= 0;
      op.hit_way = (hit_way >= 0) ? WAY_W'(hit_way) : '0;
      op.busy = busy;
      op.uncorrectable = '0;
      op.parity_error = parity_error;

      index = op.set * NUM_WAYS + ((hit_way >= 0) ? hit_way : 0);
      answer.result = '{outcome: REPL_HIT, rule: RULE_NONE, default: '0};
      answer.victim_line = '0;
      answer.victim_dirty = 1'b0;
      if (op.hit) begin
        answer.result = access (op);
        if (kind != KIND_READ) dirty[index] = 1'b1;
        return answer;
      end

      answer.result = access (op);
      if (answer.result.outcome == REPL_MISS) begin
        index = op.set * NUM_WAYS + int'(answer.result.way);
        answer.victim_line = lines[index];
        answer.victim_dirty = answer.result.victim_valid && dirty[index];
        lines[index] = line;
        dirty[index] = kind != KIND_READ;
      end
      return answer;
    endfunction

  endclass

endpackage
