// Quota flags at an interval boundary and beside a drain, fills beside a hit flood and a drain
class lgn_test_review_timing extends lgn_test_checked;
  typedef line_addr_t line_list_t[$];

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    bit slverr;
    case (variant)
      "quota_boundary_behind": set_budget(160, 0, 2000);
      "quota_drain_beside_miss": set_budget(60, 1, 2000);
      "fill_parity_flood": set_budget(60, 0, 64 * (2 * 200 + 128) + 4000);
      "drain_beside_fills": set_budget(120, 1, 2000);
      default: set_budget(40, 0, 1000);
    endcase
    env.wait_ready();
`ifdef LGN_REPL_MODEL
    case (variant)
      "quota_boundary_behind": quota_boundary_behind();
      "quota_drain_beside_miss": quota_drain_beside_miss();
      "fill_parity_flood": fill_parity_flood();
      "drain_beside_fills": drain_beside_fills();
      default: fail($sformatf("unknown review timing test %s", variant));
    endcase
`else
    fail("these tests need the replacement model, which is not compiled in");
`endif
    env.flush_at_end = 1;
  endtask

  // SERIAL STEPS
  // One request of a slice at a time, with its write-back finished, so exact prediction
  // holds while several slices are set up at once
  task serial(int unsigned port, line_addr_t line, int unsigned part, bit dirty);
    lgn_tb_request request;
    int unsigned slice = slice_of_line(line);
    if (dirty) write(port, line, part, request);
    else read(port, line, part, request);
    wait_slice_idle(slice);
  endtask

  task wait_all(ref lgn_tb_request requests[$], input string what);
    foreach (requests[index]) expect_response(requests[index], requests[index].is_write() ? RSP_ACK :
                                              RSP_DATA, what);
  endtask

  task expect_occupancy(int unsigned slice, int unsigned part, string what);
`ifdef LGN_REPL_MODEL
    expect_counter(slice, CNT_OCC, part, env.model.repl[slice].parts[part].occupancy, what);
`endif
  endtask

  function void expect_reads(line_addr_t line, int unsigned wanted, string what);
    int unsigned seen = env.mem[slice_of_line(line)].reads_of(line);
    if (seen != wanted)
      fail($sformatf("%s: line %h read from memory %0d times, expected %0d", what, line, seen,
                     wanted));
  endfunction

  task wait_occupancy(int unsigned slice, int unsigned part, int unsigned wanted, string what);
    data_t value;
    longint start = env.cycle;
    do begin
      read_counter(slice, CNT_OCC, part, value);
      if (env.cycle - start > env.regs.maint_limit()) begin
        fail($sformatf("%s: slice %0d partition %0d occupancy %0d, expected %0d", what, slice,
                       part, value, wanted));
        return;
      end
    end while (value != wanted);
  endtask

`ifdef LGN_REPL_MODEL
  // DRAIN IN THE MODEL
  // Sets from 0 upward and ways from 0 upward, each valid line of the partition evicted
  // while the partition is over its active quota
  function line_list_t drain_model(int unsigned slice, int unsigned part);
    line_list_t evicted;
    lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
    for (int unsigned set = 0; set < env.sets; set++) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        lgn_repl_model_pkg::repl_way_t entry = repl.way_state(set, way);
        if (!repl.over_quota(PART_W'(part))) return evicted;
        if (entry.valid && entry.part == PART_W'(part)) begin
          evicted.push_back(repl.line_at(set, way));
          repl.invalidate(set, way);
        end
      end
    end
    return evicted;
  endfunction

  function lgn_repl_model_pkg::repl_request_t model_request(line_addr_t line, int unsigned part,
                                                            bit dirty);
    return env.model.repl[slice_of_line(line)].request(
        line, PART_W'(part), dirty ? KIND_WRITE : KIND_READ);
  endfunction

  // The victim a miss by part in set would take now
  function int victim_now(int unsigned slice, int unsigned set, int unsigned part);
    lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
    lgn_repl_model_pkg::repl_rule_e rule;
    int way = -1;
    logic [NUM_WAYS-1:0] candidates = repl.eligible_ways(set, PART_W'(part));
    if (candidates != 0) repl.choose_victim(set, candidates, way, rule);
    return way;
  endfunction

  // QUOTA BOUNDARY WITH A MISS BEHIND
  // Partition 5 has quota 10 and holds four lines, one of them dirty in set 20, and
  // partition 6 brings the interval to 15 of its 16 misses. With quota 5 pending, a miss
  // of partition 5 to set 21 ends the interval and takes the occupancy to 5, and the
  // partition's next miss, in set 20, follows it by one to four cycles (a hit of
  // partition 6 between them from two cycles on). That miss is at the new quota and must
  // evict its own dirty line, so the occupancy stays at 5.
  task quota_boundary_behind();
    localparam int unsigned P = 5, Q = 6;
    bit slverr;
    env.regs.set_control(1'b0, 4, slverr);
    env.regs.set_quota(P, 10, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    env.model.exact = 1;

    for (int unsigned index = 0; index < 4; index++) begin
      automatic int unsigned slice = index;
      fork
        begin
          serial(slice, env.line_in(slice, 20, 0), P, 1'b1);
          for (int unsigned set = 22; set < 25; set++) serial(slice, env.line_in(slice, set, 0), P,
                                                              1'b0);
          serial(slice, env.line_in(slice, 30, 0), Q, 1'b0);
          for (int unsigned set = 31; set < 41; set++) serial(slice, env.line_in(slice, set, 0), Q,
                                                              1'b0);
        end
      join_none
    end
    wait fork;
    env.drain();
    for (int unsigned slice = 0; slice < 4; slice++) begin
      if (env.model.repl[slice].interval_misses != 15 ||
          env.model.repl[slice].parts[P].occupancy != 4)
        fail($sformatf("slice %0d set up with %0d misses and occupancy %0d, expected 15 and 4",
                       slice, env.model.repl[slice].interval_misses,
                       env.model.repl[slice].parts[P].occupancy));
      expect_occupancy(slice, P, "occupancy before the boundary");
    end
    void'(env.model.exact_step_clean("set-up"));

    env.regs.set_quota(P, 5, slverr);
    if (slverr) fail("quota 5 refused");
    for (int unsigned slice = 0; slice < 4; slice++) boundary_then_miss(slice, slice + 1);

    env.model.exact = 1;
    for (int unsigned slice = 0; slice < 4; slice++) begin
      serial(0, env.line_in(slice, 20, 1), P, 1'b0);
      serial(1, env.line_in(slice, 21, 0), P, 1'b0);
      serial(2, env.line_in(slice, 20, 0), P, 1'b0);
      expect_occupancy(slice, P, "occupancy after the reads behind the boundary");
    end
    void'(env.model.exact_step_clean("reads behind the boundary"));
  endtask

  task boundary_then_miss(int unsigned slice, int unsigned gap);
    localparam int unsigned P = 5, Q = 6;
    line_addr_t ender = env.line_in(slice, 21, 0);
    line_addr_t hit_line = env.line_in(slice, 30, 0);
    line_addr_t behind = env.line_in(slice, 20, 1);
    line_addr_t own = env.line_in(slice, 20, 0);
    lgn_tb_request requests[$];
    lgn_repl_model_pkg::repl_request_t outcome;
    string what = $sformatf("slice %0d, miss %0d cycles behind the boundary", slice, gap);
    data_t value;

    env.model.exact = 0;
    requests.push_back(lgn_tb_request::make_read(lgn_env::addr_of(ender), 63, P));
    env.port[0].send(requests[0]);
    env.wait_cycles(1);
    if (gap >= 2) begin
      requests.push_back(lgn_tb_request::make_read(lgn_env::addr_of(hit_line), 31, Q));
      env.port[1].send(requests[$]);
      env.wait_cycles(gap - 1);
    end
    requests.push_back(lgn_tb_request::make_read(lgn_env::addr_of(behind), 63, P));
    env.port[2].send(requests[$]);

    // The model takes the three in the order sent
    outcome = model_request(ender, P, 1'b0);
    if (!outcome.result.interval_end) fail($sformatf("%s: model ends no interval", what));
    if (gap >= 2) void'(model_request(hit_line, Q, 1'b0));
    outcome = model_request(behind, P, 1'b0);
    if (outcome.victim_line != own || !outcome.victim_dirty)
      fail($sformatf("%s: model victim %h, expected the partition's own dirty line", what,
                     outcome.victim_line));

    wait_all(requests, what);
    env.drain();
    expect_reads(ender, 1, what);
    expect_reads(behind, 1, what);
    expect_writes(own, 1, $sformatf("%s, own line at the quota", what));
    read_counter(slice, CNT_OCC, P, value);
    if (value > 5) fail($sformatf("%s: occupancy %0d above the active quota 5", what, value));
    expect_occupancy(slice, P, what);
  endtask

  // QUOTA DRAIN BESIDE ANOTHER PARTITION'S MISS
  // Set s2 of each slice is full: an expired dirty line of partition R2 in way 0 and a
  // fresh one in way 1, 13 lines of partition R and a dirty line B of partition Q in way
  // 15. Q holds nine lines, the first in walk order a dirty line A in set 0. The boundary
  // activates quota 8 for Q, and a read miss L of R to set s2 is sent a few cycles later,
  // at a different offset in each slice. In serial order either the drain goes first and
  // L takes the expired line, or L takes B as a line over its quota and the drain finds
  // nothing to evict. A and B both going is no serial order. The first round spreads the
  // offsets six cycles apart, and the second, on partitions and sets of its own, steps
  // them one cycle apart across the change of order that the first round found.
  static function int unsigned drained_part(int unsigned round);
    return round ? 5 : 2;
  endfunction

  static function int unsigned missing_part(int unsigned round);
    return round ? 7 : 3;
  endfunction

  static function int unsigned expiring_part(int unsigned round);
    return round ? 6 : 4;
  endfunction

  task quota_drain_beside_miss();
    int unsigned s2[2] = '{40, 80};
    int unsigned offsets[NUM_SLICES];
    bit drain_first[NUM_SLICES];
    int unsigned change = 0;
    int unsigned orders = 0;
    bit slverr;
    foreach (s2[round]) while (monitor_part(9'(s2[round])) == expiring_part(round)) s2[round]++;

    env.regs.set_control(1'b0, 20, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    env.model.exact = 1;

    // Two intervals with misses only leave R2 thrashing, PHG 0
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
        foreach (s2[round]) serial(slice, env.line_in(slice, s2[round], k), expiring_part(round), 1'b1);
      env.regs.end_interval();
    end

    for (int unsigned index = 0; index < NUM_SLICES; index++) begin
      automatic int unsigned slice = index;
      fork
        foreach (s2[round]) begin
          for (int unsigned k = 2; k < 15; k++)
            serial(slice, env.line_in(slice, s2[round], k), missing_part(round), 1'b0);
          serial(slice, env.line_in(slice, s2[round], 15), drained_part(round), 1'b1);
          serial(slice, env.line_in(slice, 0, round), drained_part(round), 1'b1);
          for (int unsigned set = s2[round] + 1; set < s2[round] + 8; set++)
            serial(slice, env.line_in(slice, set, 0), drained_part(round), 1'b0);
        end
      join_none
    end
    wait fork;
    env.drain();
    void'(env.model.exact_step_clean("set-up"));
    env.model.exact = 0;

    foreach (offsets[slice]) offsets[slice] = 4 + 6 * slice;
    drain_beside_miss(0, s2[0], offsets, drain_first);
    while (change < NUM_SLICES && !drain_first[change]) change++;
    foreach (offsets[slice]) offsets[slice] = (change == 0) ? slice : offsets[change - 1] - 1 + slice;
    drain_beside_miss(1, s2[1], offsets, drain_first);
    foreach (drain_first[slice]) orders |= 1 << drain_first[slice];
    if (orders != 3)
      fail($sformatf("second round saw one order only (drain first %0b), so the miss and the drain step did not meet",
                     orders[1]));

    env.model.exact = 1;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (s2[round]) begin
        serial(0, env.line_in(slice, 0, round), drained_part(round), 1'b0);
        serial(1, env.line_in(slice, s2[round], 15), drained_part(round), 1'b0);
        serial(2, env.line_in(slice, s2[round], 0), expiring_part(round), 1'b0);
        serial(3, env.line_in(slice, s2[round], 16), missing_part(round), 1'b0);
        expect_occupancy(slice, drained_part(round), "occupancy after the reads behind the drain");
        expect_occupancy(slice, missing_part(round), "occupancy after the reads behind the drain");
        expect_occupancy(slice, expiring_part(round), "occupancy after the reads behind the drain");
      end
    end
    void'(env.model.exact_step_clean("reads behind the drain"));
  endtask

  task drain_beside_miss(int unsigned round, int unsigned s2, int unsigned offsets[NUM_SLICES],
                         output bit drain_first[NUM_SLICES]);
    int unsigned Q = drained_part(round), R = missing_part(round), R2 = expiring_part(round);
    lgn_tb_request requests[$];
    bit slverr;

    env.regs.set_quota(Q, 8, slverr);
    if (slverr) fail("quota 8 refused");
    fork
      env.regs.end_interval();
      for (int unsigned offset = 0; requests.size() < NUM_SLICES; offset++) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (offsets[slice] == offset) begin
            requests.push_back(lgn_tb_request::make_read(
                               lgn_env::addr_of(env.line_in(slice, s2, 16)), 63, R));
            env.port[slice].send(requests[$]);
          end
        end
        env.wait_cycles(1);
      end
    join
    wait_all(requests, "read miss beside the drain");
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      wait_occupancy(slice, Q, 8, "drain to quota 8");
    env.drain();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      line_addr_t first = env.line_in(slice, 0, round);
      line_addr_t over = env.line_in(slice, s2, 15);
      line_addr_t expired = env.line_in(slice, s2, 0);
      line_addr_t miss = env.line_in(slice, s2, 16);
      int unsigned written_first = env.mem[slice].writes_of(first);
      int unsigned written_over = env.mem[slice].writes_of(over);
      int unsigned written_expired = env.mem[slice].writes_of(expired);
      string what = $sformatf("round %0d, slice %0d, miss sent %0d cycles into the boundary write",
                              round, slice, offsets[slice]);
      lgn_repl_model_pkg::repl_request_t outcome;
      line_list_t drained;

      // The set-up must tell the two orders apart
      if (victim_now(slice, s2, R) != 15) fail($sformatf("%s: model victim over quota is way %0d",
                                                         what, victim_now(slice, s2, R)));
      env.model.repl[slice].parts[Q].occupancy--;
      if (victim_now(slice, s2, R) != 0) fail($sformatf("%s: model victim at quota is way %0d",
                                                        what, victim_now(slice, s2, R)));
      env.model.repl[slice].parts[Q].occupancy++;

      if (written_over == 1 && written_first == 0 && written_expired == 0) drain_first[slice] = 0;
      else if (written_over == 0 && written_first == 1 && written_expired == 1) drain_first[slice] = 1;
      else begin
        fail($sformatf("%s: %0d, %0d and %0d write-backs of the drained partition's first line, its line in the miss's set and the expired line, which no serial order gives",
                       what, written_first, written_over, written_expired));
        drain_first[slice] = written_over == 0;
      end
      lgn_report::info($sformatf("%s: %s first", what, drain_first[slice] ? "drain step" : "miss"));
      if (drain_first[slice]) begin
        drained = drain_model(slice, Q);
        outcome = model_request(miss, R, 1'b0);
      end else begin
        outcome = model_request(miss, R, 1'b0);
        drained = drain_model(slice, Q);
      end
      if (outcome.victim_line != (drain_first[slice] ? expired : over))
        fail($sformatf("%s: model victim %h in that order", what, outcome.victim_line));
      if (drained.size() != drain_first[slice] || (drain_first[slice] && drained[0] != first))
        fail($sformatf("%s: model drains %0d lines in that order", what, drained.size()));
      expect_reads(miss, 1, what);
      if (written_first != 0) memory_matches(first, what);
      if (written_over != 0) memory_matches(over, what);
      if (written_expired != 0) memory_matches(expired, what);
      expect_occupancy(slice, Q, what);
      expect_occupancy(slice, R, what);
      expect_occupancy(slice, R2, what);
    end
  endtask
`endif

  // FILLS OF BOTH PARITIES UNDER A HIT FLOOD
  // Read misses to set 4 and then set 5 of slice 1 have their fills arrive while every
  // port floods the slice with one-beat reads that hit beat 0 of lines in even sets, so
  // the even fill becomes ready first. The flood outlasts the response bound. The odd
  // fill's banks are idle, so its read must complete within one tracker's term of the
  // bound, 2L + 128 cycles of its send, and the even fill within the bound itself.
  task fill_parity_flood();
    localparam int unsigned SLICE = 1;
    line_addr_t resident[$];
    lgn_tb_request even_fill;
    lgn_tb_request odd_fill;
    int unsigned reads_before;
    longint flood_end;
    longint bound;
    int unsigned sent[NUM_PORTS];

    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 24;
      env.mem[slice].latency_max = 24;
      env.mem[slice].write_latency_max = 10;
      env.mem[slice].reorder = 0;
      env.mem[slice].interleave = 0;
    end
    for (int unsigned set = 8; set < 40; set += 2) begin
      resident.push_back(env.line_in(SLICE, set, 0));
      serial(resident.size() % NUM_PORTS, resident[$], 0, 1'b0);
    end
    env.drain();

    reads_before = env.mem[SLICE].reads;
    even_fill = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(SLICE, 4, 0)), 63, 0);
    odd_fill = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(SLICE, 5, 0)), 63, 0);
    env.port[0].send(even_fill);
    env.port[1].send(odd_fill);
    env.wait_cycles(20);
    bound = 64 * (2 * ((lgn_report::latency_bound > 24) ? lgn_report::latency_bound : 24) + 128);
    flood_end = env.cycle + bound + 1000;

    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        while (env.cycle < flood_end) begin
          if (env.port[port].pending.size() < 2) begin
            line_addr_t line = resident[lgn_random::range(0, resident.size() - 1)];
            env.port[port].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 31, port % 4));
            sent[port]++;
          end
          env.wait_cycles(1);
        end
      join_none
    end
    wait fork;
    env.drain();

    expect_response(even_fill, RSP_DATA, "even fill under the flood");
    expect_response(odd_fill, RSP_DATA, "odd fill under the flood");
    if (env.mem[SLICE].reads != reads_before + 2)
      fail($sformatf("%0d memory reads during the flood, expected the two fills",
                     env.mem[SLICE].reads - reads_before));
    lgn_report::info($sformatf("flood of %0d reads over %0d cycles; even fill %0d cycles, odd fill %0d cycles",
                               sent.sum(), bound + 1000, even_fill.done_cycle - even_fill.send_cycle,
                               odd_fill.done_cycle - odd_fill.send_cycle));
    if (odd_fill.done_cycle - odd_fill.send_cycle > request_time())
      fail($sformatf("odd fill took %0d cycles under the flood, at most %0d expected",
                     odd_fill.done_cycle - odd_fill.send_cycle, request_time()));
    if (even_fill.done_cycle - even_fill.send_cycle > bound)
      fail($sformatf("even fill took %0d cycles under the flood, the bound is %0d",
                     even_fill.done_cycle - even_fill.send_cycle, bound));
  endtask

`ifdef LGN_REPL_MODEL
  // DRAIN STEPS BESIDE FILLS OF THE SAME BANKS
  // Partition 7 holds twelve dirty lines of each slice, one in each set 4, 8 and on to
  // 48, and quota 4 drains the first eight. Read misses of partition 8 to sets 6, 10 and
  // on to 50 have their fills held, and from an offset after the boundary write that
  // differs by slice one fill is let through every two cycles, so fills to banks 0 and
  // 2 land while the drain reads dirty victims from the same banks.
  task drain_beside_fills();
    localparam int unsigned Q = 7, R = 8;
    lgn_tb_request requests[$];
    bit slverr;
    int unsigned reads_before[NUM_SLICES];

    env.regs.set_control(1'b0, 20, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    env.model.exact = 1;
    for (int unsigned index = 0; index < NUM_SLICES; index++) begin
      automatic int unsigned slice = index;
      fork
        for (int unsigned set = 4; set <= 48; set += 4)
          serial(slice, env.line_in(slice, set, 0), Q, 1'b1);
      join_none
    end
    wait fork;
    env.drain();
    void'(env.model.exact_step_clean("set-up"));
    env.model.exact = 0;

    env.regs.set_quota(Q, 4, slverr);
    if (slverr) fail("quota 4 refused");
    foreach (env.mem[slice]) begin
      env.mem[slice].hold_reads = 1;
      env.mem[slice].reorder = 0;
      reads_before[slice] = env.mem[slice].reads;
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned set = 6; set <= 50; set += 4) begin
        lgn_tb_request request = lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(slice, set, 0)), 63, R);
        env.port[(slice + set) % NUM_PORTS].send(request);
        requests.push_back(request);
      end
    end
    foreach (env.mem[slice]) begin
      for (int unsigned wait_count = 0; env.mem[slice].reads != reads_before[slice] + 12;
           wait_count++) begin
        if (wait_count == 4000) begin
          fail($sformatf("slice %0d sent %0d of 12 fill reads", slice,
                         env.mem[slice].reads - reads_before[slice]));
          break;
        end
        env.wait_cycles(1);
      end
    end

    // Fill k of slice s is let through at cycle 4 s + 2 k
    fork
      env.regs.end_interval();
      for (int unsigned offset = 0; offset <= 4 * (NUM_SLICES - 1) + 24; offset++) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (offset < 4 * slice) continue;
          if (offset == 4 * slice + 24) env.mem[slice].hold_reads = 0;
          else if (offset < 4 * slice + 24 && offset % 2 == 0) env.mem[slice].release_reads++;
        end
        env.wait_cycles(1);
      end
    join
    wait_all(requests, "read miss beside the drain");
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      wait_occupancy(slice, Q, 4, "drain to quota 4");
    env.drain();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      line_list_t drained;
      bit evicted[line_addr_t];
      string what = $sformatf("slice %0d, fills let through from cycle %0d of the boundary write",
                              slice, 4 * slice);
      for (int unsigned set = 6; set <= 50; set += 4)
        void'(model_request(env.line_in(slice, set, 0), R, 1'b0));
      drained = drain_model(slice, Q);
      if (drained.size() != 8) fail($sformatf("%s: model drains %0d lines", what, drained.size()));
      foreach (drained[index]) evicted[drained[index]] = 1'b1;
      for (int unsigned set = 4; set <= 48; set += 4) begin
        line_addr_t line = env.line_in(slice, set, 0);
        expect_writes(line, evicted.exists(line) ? 1 : 0, $sformatf("%s, set %0d", what, set));
        if (evicted.exists(line)) memory_matches(line, what);
      end
      expect_occupancy(slice, Q, what);
      expect_occupancy(slice, R, what);
    end

    env.model.exact = 1;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned set = 4; set <= 48; set += 8)
        serial(set % NUM_PORTS, env.line_in(slice, set, 0), Q, 1'b0);
      for (int unsigned set = 6; set <= 50; set += 8)
        serial(set % NUM_PORTS, env.line_in(slice, set, 0), R, 1'b0);
    end
    void'(env.model.exact_step_clean("reads behind the drain"));
  endtask
`endif
endclass
