class lgn_env;
  typedef logic [lgn_pkg::LINE_ADDR_W-1:0] line_addr_t;
  typedef int unsigned counter_table_t[lgn_pkg::NUM_SLICES][lgn_pkg::NUM_PARTS];

  virtual lgn_clock_if clock_vif;
  virtual lgn_apb_if apb_vif;
  int unsigned sets;
  longint cycle;
  longint cycle_limit = 3_000_000;

  lgn_memory_image image;
  lgn_ref_model model;
  lgn_requester port[lgn_pkg::NUM_PORTS];
  lgn_axi_memory mem[lgn_pkg::NUM_SLICES];
  lgn_apb_driver apb;
  lgn_reg_helper regs;

  // RESET
  bit in_reset = 1'b1;
  int unsigned reset_remaining = 8;
  int unsigned resets;
  longint reset_release_cycle = -1;

  // END-OF-TEST OPTIONS
  bit flush_at_end;  // clean everything and compare memory with the model
  bit full_flush_at_end;  // clean and invalidate everything, compare memory and counters
  longint drain_limit = 200_000;

  // MEMORY OBSERVATIONS SINCE RESET
  bit count_reads_by_line;  // keep reads_by_line, for tests that tell hits by fills
  int unsigned reads_by_line[line_addr_t];
  bit written_back[line_addr_t];  // lines that had an AW, so a read of them may be served
                                  // from the write-back buffer and go uncounted
  int unsigned reads_at_reset[lgn_pkg::NUM_SLICES];
  int unsigned read_errors_at_reset[lgn_pkg::NUM_SLICES];

  // The specification asks that every R beat and B be taken within a bounded time and
  // gives no figure, so the bench takes the smallest response bound, 64 * 128 cycles.
  // Without this limit a beat that is never taken would grow L, and with it the response
  // bound, for ever.
  localparam longint MEMORY_STALL_LIMIT = 64 * 128;
  longint r_stalled[lgn_pkg::NUM_SLICES];
  longint b_stalled[lgn_pkg::NUM_SLICES];

  // Interrupt and port observations
  int unsigned irq_error_cycles;
  int unsigned irq_maint_cycles;

  function new(int unsigned sets, bit [63:0] seed, virtual lgn_clock_if clock_vif,
               virtual lgn_port_if port_vif[lgn_pkg::NUM_PORTS],
               virtual lgn_axi_if axi_vif[lgn_pkg::NUM_SLICES], virtual lgn_apb_if apb_vif);
    this.sets = sets;
    this.clock_vif = clock_vif;
    this.apb_vif = apb_vif;
    image = new(seed);
    model = new(image, sets);
    foreach (port[index]) port[index] = new(index, port_vif[index], model);
    foreach (mem[slice]) mem[slice] = new(slice, axi_vif[slice], image, model);
    apb = new(apb_vif);
    regs = new(apb, model);
    clock_vif.rst_n = 1'b0;
    set_reset_flags(1'b1);
  endfunction

  function void set_reset_flags(bit value);
    foreach (port[index]) port[index].in_reset = value;
    foreach (mem[slice]) mem[slice].in_reset = value;
    apb.in_reset = value;
  endfunction

  // CLOCK LOOP
  task run_clock();
    forever begin
      @(negedge clock_vif.clk_i);
      cycle++;
      lgn_report::cycle = cycle;
      model.cycle = cycle;
      foreach (port[index]) port[index].cycle = cycle;
      foreach (mem[slice]) mem[slice].cycle = cycle;
      apb.cycle = cycle;

      if (in_reset) begin
        if (reset_remaining == 0) begin
          in_reset = 0;
          set_reset_flags(1'b0);
          reset_release_cycle = cycle;
        end else begin
          reset_remaining--;
        end
      end
      clock_vif.rst_n = !in_reset;

      foreach (port[index]) port[index].drive();
      foreach (mem[slice]) mem[slice].drive();
      apb.drive();
      #1;
      foreach (port[index]) port[index].stalled = 1'b0;
      foreach (port[index]) port[index].sample();
      foreach (mem[slice]) mem[slice].sample();
      apb.sample();
      observe_memory();
      if (stall_seen()) lgn_report::stall_cycles++;
      foreach (port[index]) port[index].judge_answers();
      if (cycle % 64 == 0) update_latency_bound();
      check_reset_release();
      if (apb_vif.irq_error) irq_error_cycles++;
      if (apb_vif.irq_maint) irq_maint_cycles++;

      if (cycle >= cycle_limit && !lgn_report::finish_requested)
        lgn_report::fail_and_finish($sformatf("cycle limit %0d reached", cycle_limit));
    end
  endtask

  function void observe_memory();
    foreach (mem[slice]) begin
      if (mem[slice].vif.ar_valid && mem[slice].vif.ar_ready && count_reads_by_line) begin
        line_addr_t line = mem[slice].vif.ar.addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W];
        if (!reads_by_line.exists(line)) reads_by_line[line] = 0;
        reads_by_line[line]++;
      end
      if (mem[slice].vif.aw_valid && mem[slice].vif.aw_ready)
        written_back[mem[slice].vif.aw.addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W]] = 1'b1;
      r_stalled[slice] = (mem[slice].vif.r_valid && !mem[slice].vif.r_ready) ?
          r_stalled[slice] + 1 : 0;
      b_stalled[slice] = (mem[slice].vif.b_valid && !mem[slice].vif.b_ready) ?
          b_stalled[slice] + 1 : 0;
      if (r_stalled[slice] == MEMORY_STALL_LIMIT)
        lgn_report::fail($sformatf(
                         "slice %0d: R beat not taken in %0d cycles", slice, MEMORY_STALL_LIMIT));
      if (b_stalled[slice] == MEMORY_STALL_LIMIT)
        lgn_report::fail($sformatf("slice %0d: B not taken in %0d cycles", slice, MEMORY_STALL_LIMIT
                         ));
    end
  endfunction

  function bit stall_seen();
    foreach (port[index]) if (port[index].stalled) return 1'b1;
    return 1'b0;
  endfunction

  function void update_latency_bound();
    longint bound = 0;
    foreach (mem[slice]) if (mem[slice].latency_bound() > bound) bound = mem[slice].latency_bound();
    lgn_report::latency_bound = bound;
  endfunction

  // After reset the ports are ready within SETS + 16 cycles of the internal release, which
  // follows rst_ni by two cycles, and no AXI request comes before that
  bit ready_seen;

  function void check_reset_release();
    if (in_reset || reset_release_cycle < 0) begin
      ready_seen = 0;
      return;
    end
    if (ready_seen) return;
    if (port[0].vif.req_ready) begin
      ready_seen = 1'b1;
      return;
    end
    foreach (mem[slice]) begin
      if (mem[slice].vif.ar_valid || mem[slice].vif.aw_valid)
        lgn_report::fail($sformatf("slice %0d requests memory before the ports are ready", slice));
    end
    if (cycle - reset_release_cycle == longint'(sets) + 18 + 1)
      lgn_report::fail($sformatf("port 0 not ready %0d cycles after reset", sets + 18));
  endfunction

  // Assert reset for some cycles; every testbench model forgets its state with the design
  task reset_dut(int unsigned cycles);
    @(posedge clock_vif.clk_i);
    in_reset = 1'b1;
    reset_remaining = cycles;
    set_reset_flags(1'b1);
    foreach (port[index]) port[index].reset();
    foreach (mem[slice]) mem[slice].reset();
    apb.reset();
    model.reset();
    regs.reset();
    reads_by_line.delete();
    written_back.delete();
    foreach (mem[slice]) begin
      reads_at_reset[slice] = mem[slice].reads;
      read_errors_at_reset[slice] = mem[slice].read_errors;
    end
    resets++;
    while (in_reset) @(posedge clock_vif.clk_i);
  endtask

  // WAITING
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge clock_vif.clk_i);
  endtask

  task wait_ready(longint limit = 20000);
    longint start = cycle;
    while (in_reset) @(posedge clock_vif.clk_i);
    while (!port[0].vif.req_ready) begin
      @(posedge clock_vif.clk_i);
      if (cycle - start > limit) begin
        lgn_report::fail($sformatf("port 0 ready not seen within %0d cycles of reset", limit));
        return;
      end
    end
  endtask

  function bit ports_busy();
    foreach (port[index]) if (port[index].busy()) return 1'b1;
    return 1'b0;
  endfunction

  function bit memory_busy();
    foreach (mem[slice]) if (!mem[slice].idle()) return 1'b1;
    return 1'b0;
  endfunction

  task wait_ports_idle(longint limit = 200_000);
    longint start = cycle;
    while (ports_busy()) begin
      @(posedge clock_vif.clk_i);
      if (cycle - start > limit) begin
        lgn_report::fail($sformatf("ports still busy %0d cycles into the drain", limit));
        return;
      end
    end
  endtask

  // Wait until memory has been quiet for a while, so write-backs have finished
  task wait_memory_quiet(int unsigned quiet = 300, longint limit = 200_000);
    longint start = cycle;
    int unsigned calm = 0;
    int unsigned last_writes = 0;
    int unsigned last_reads = 0;
    while (calm < quiet) begin
      int unsigned writes = 0;
      int unsigned reads = 0;
      @(posedge clock_vif.clk_i);
      foreach (mem[slice]) begin
        writes += mem[slice].writes;
        reads += mem[slice].reads;
      end
      if (memory_busy() || writes != last_writes || reads != last_reads) calm = 0;
      else calm++;
      last_writes = writes;
      last_reads  = reads;
      if (cycle - start > limit) begin
        lgn_report::fail($sformatf("memory traffic did not stop within %0d cycles", limit));
        foreach (mem[slice]) lgn_report::info(mem[slice].describe());
        return;
      end
    end
  endtask

  task drain();
    wait_ports_idle(drain_limit);
    wait_memory_quiet(300, drain_limit);
  endtask

  // END OF TEST
  task finish();
    drain();
    report_answers();
    if (model.exact) model.check_exact_residue();
    if (full_flush_at_end) check_full_flush();
    else if (flush_at_end) check_flush();
  endtask

  function void report_answers();
    int unsigned retries = 0;
    int unsigned errors = 0;
    longint worst = -1;
    string worst_text = "none";
    foreach (port[index]) begin
      retries += port[index].answers_judged[0];
      errors += port[index].answers_judged[1];
      if (port[index].answer_worst > worst) begin
        worst = port[index].answer_worst;
        worst_text = port[index].answer_worst_text;
      end
    end
    lgn_report::info($sformatf(
                     "%0d RETRY and %0d ERROR answers judged against 64 + S, slowest %s",
                     retries, errors, worst_text));
  endfunction

  task check_flush();
    bit exact = model.exact;
    model.exact = 0;
    regs.flush_all(1'b0);
    // Memory must match as soon as the flush reports done, before any further waiting
    void'(model.compare_memory());
    model.exact = exact;
  endtask

  // Clean every line, compare memory with the model, invalidate every line, then check
  // the counters of every slice and partition against what the model can predict
  task check_full_flush();
    bit exact = model.exact;
    counter_table_t occupancy;
    counter_table_t hits;
    counter_table_t misses;
    counter_table_t hits_after;
    counter_table_t misses_after;
    int unsigned mismatches;
    bit done;
    model.exact = 0;
    read_counters(0, hits);
    read_counters(1, misses);
    read_counters(2, occupancy);
    check_settled_occupancy(occupancy);

    maintain(lgn_pkg::MT_OP_CLEAN, done);
    if (!done) return;
    mismatches = model.compare_memory();  // at once, since memory must match when done is read
    lgn_report::info($sformatf(
                     "clean of every line done, %0d lines compared, %0d mismatches",
                     model.expected.size(),
                     mismatches
                     ));
    check_occupancy("after the clean", 1'b0, occupancy);

    maintain(lgn_pkg::MT_OP_INVAL, done);
    if (!done) return;
    mismatches = model.compare_memory();
    lgn_report::info($sformatf("invalidate of every line done, %0d mismatches", mismatches));
    check_occupancy("after the invalidate", 1'b1, occupancy);

    // Maintenance lookups are never counted
    read_counters(0, hits_after);
    read_counters(1, misses_after);
    foreach (hits[slice, part]) begin
      if (hits_after[slice][part] != hits[slice][part] ||
          misses_after[slice][part] != misses[slice][part])
        lgn_report::fail($sformatf(
                         "slice %0d partition %0d: %0d hits and %0d misses after the flushes, %0d and %0d before",
                         slice,
                         part,
                         hits_after[slice][part],
                         misses_after[slice][part],
                         hits[slice][part],
                         misses[slice][part]
                         ));
    end
    check_lookup_counters(hits, misses);
    model.exact = exact;
  endtask

  // Occupancy once traffic has settled. Lines leave a slice only through invalidation, a
  // failed fill, a drain or an uncorrectable tag entry, and otherwise a miss with
  // allocation replaces a victim or fills an invalid way. So with the reset configuration,
  // no maintenance command and no failed fill since reset, a set holds exactly min(16, D)
  // valid lines, D being the lines of the set that a read, a write or a stash of a
  // partition with STASH.EN looked up. In a set with D at most 16 nothing was evicted and
  // each line belongs to the partition of its first lookup, which the model knows when
  // only one partition read or wrote the line. Every
  // other case gets bounds: at most min(16, D) lines per set and at most the lines that a
  // partition looked up, never more than its quota.
  task check_settled_occupancy(counter_table_t occupancy);
    typedef bit line_set_t[line_addr_t];
    line_set_t set_lines[lgn_pkg::NUM_SLICES][int unsigned];
    int unsigned owners[line_addr_t];  // partitions that allocated the line, one bit each
    bit plain = regs.changes == 0;
    longint quota[lgn_pkg::NUM_PARTS];
    int unsigned exact_slices = 0;

    for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
      quota[part] = (regs.applied.quota[part] > regs.pending.quota[part]) ?
          regs.applied.quota[part] : regs.pending.quota[part];
    end

    // Lines that a read or write looked up, by slice and set
    foreach (port[index]) begin
      foreach (port[index].lookups[position]) begin
        lgn_requester::lookup_t entry = port[index].lookups[position];
        int unsigned slice = lgn_pkg::slice_of_line(entry.line);
        // A stash allocates only with STASH.EN set
        if (entry.stash && !regs.applied.stash_en[entry.part] && !regs.pending.stash_en[entry.part])
          continue;
        set_lines[slice][set_of_line(entry.line)][entry.line] = 1'b1;
        if (!owners.exists(entry.line)) owners[entry.line] = 0;
        owners[entry.line] |= 1 << entry.part;
      end
    end

    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      bit exact_slice = plain && mem[slice].read_errors == read_errors_at_reset[slice];
      longint held = 0;
      longint total = 0;
      longint least[lgn_pkg::NUM_PARTS] = '{default: 0};
      longint most[lgn_pkg::NUM_PARTS] = '{default: 0};

      foreach (set_lines[slice][set]) begin
        int unsigned lines = set_lines[slice][set].num();
        int unsigned by_part[lgn_pkg::NUM_PARTS] = '{default: 0};
        held += (lines > lgn_pkg::NUM_WAYS) ? lgn_pkg::NUM_WAYS : lines;
        foreach (set_lines[slice][set][line]) begin
          for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
            if (!owners[line][part]) continue;
            by_part[part]++;
            if (lines <= lgn_pkg::NUM_WAYS && owners[line] == (1 << part)) least[part]++;
          end
        end
        for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++)
        most[part] += (by_part[part] > lgn_pkg::NUM_WAYS) ? lgn_pkg::NUM_WAYS : by_part[part];
      end

      for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
        longint upper = (most[part] < quota[part]) ? most[part] : quota[part];
        longint lower = exact_slice ? least[part] : 0;
        total += occupancy[slice][part];
        if (occupancy[slice][part] > upper || occupancy[slice][part] < lower)
          lgn_report::fail($sformatf(
                           "slice %0d partition %0d occupancy %0d before the flush, expected %0d to %0d",
                           slice,
                           part,
                           occupancy[slice][part],
                           lower,
                           upper
                           ));
      end
      if (exact_slice) begin
        exact_slices++;
        if (total != held)
          lgn_report::fail(
              $sformatf(
              "slice %0d holds %0d lines before the flush, expected %0d", slice, total, held));
      end else if (total > held) begin
        lgn_report::fail(
            $sformatf(
            "slice %0d holds %0d lines before the flush, at most %0d expected", slice, total, held
            ));
      end
    end
    lgn_report::info($sformatf(
                     "occupancy checked before the flush, exactly in %0d slices", exact_slices));
  endtask

  // One maintenance command over every line, waiting for MAINT_STATUS.DONE
  task maintain(lgn_pkg::lgn_mt_op_e op, output bit done);
    bit slverr;
    longint limit = 64 * longint'(sets) + 20_000;  // a walk of every way plus write-backs
    longint start = cycle;
    int unsigned failures = lgn_report::failures;
    regs.maintenance(op, lgn_pkg::MT_SCOPE_ALL, 0, '0, limit, slverr);
    if (slverr) lgn_report::fail($sformatf("maintenance op %0d over every line refused", op));
    else if (lgn_report::failures == failures)
      lgn_report::info($sformatf(
                       "maintenance op %0d over every line took %0d cycles", op, cycle - start));
    done = !slverr && lgn_report::failures == failures;
  endtask

  // kind: 0 hits, 1 misses, 2 occupancy
  task read_counters(int unsigned kind, output counter_table_t value);
    logic [lgn_pkg::APB_DATA_W-1:0] data;
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
        regs.read_counter(slice, lgn_pkg::lgn_cnt_kind_e'(kind), part, data);
        value[slice][part] = data;
      end
    end
  endtask

  task check_occupancy(string when, bit empty, counter_table_t earlier);
    counter_table_t now;
    read_counters(2, now);
    foreach (now[slice, part]) begin
      int unsigned wanted = empty ? 0 : earlier[slice][part];
      if (now[slice][part] != wanted)
        lgn_report::fail($sformatf(
                         "slice %0d partition %0d occupancy %0d %s, expected %0d",
                         slice,
                         part,
                         now[slice][part],
                         when,
                         wanted
                         ));
    end
  endtask

  // Every legal request answered since reset made one final lookup, counted as a hit or
  // a miss, except a read served from the write-back buffer, which only a line that had
  // an AW can be. Under concurrency the split between hits and misses is not predictable,
  // so the sum is checked per partition. Per slice every fill is one miss, and so is the
  // first lookup of every line, since the cache starts empty after reset.
  function void check_lookup_counters(counter_table_t hits, counter_table_t misses);
    counter_table_t most = '{default: 0};
    counter_table_t least = '{default: 0};
    bit seen[line_addr_t];
    int unsigned first_lookups[lgn_pkg::NUM_SLICES] = '{default: 0};
    int unsigned checked = 0;
    foreach (port[index]) begin
      foreach (port[index].lookups[position]) begin
        lgn_requester::lookup_t entry = port[index].lookups[position];
        int unsigned slice = lgn_pkg::slice_of_line(entry.line);
        most[slice][entry.part]++;
        if (!entry.read || !written_back.exists(entry.line)) least[slice][entry.part]++;
        if (!seen.exists(entry.line)) begin
          seen[entry.line] = 1'b1;
          first_lookups[slice]++;
        end
      end
    end
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      int unsigned slice_misses = 0;
      int unsigned fills = mem[slice].reads - reads_at_reset[slice];
      for (int unsigned part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
        longint counted = longint'(hits[slice][part]) + misses[slice][part];
        slice_misses += misses[slice][part];
        checked += most[slice][part];
        if (counted > most[slice][part] || counted < least[slice][part])
          lgn_report::fail($sformatf(
                           "slice %0d partition %0d: %0d hits and %0d misses, expected %0d to %0d lookups",
                           slice,
                           part,
                           hits[slice][part],
                           misses[slice][part],
                           least[slice][part],
                           most[slice][part]
                           ));
      end
      if (slice_misses < fills)
        lgn_report::fail(
            $sformatf("slice %0d: %0d misses counted for %0d fills", slice, slice_misses, fills));
      if (slice_misses < first_lookups[slice])
        lgn_report::fail($sformatf(
                         "slice %0d: %0d misses counted for %0d lines looked up",
                         slice,
                         slice_misses,
                         first_lookups[slice]
                         ));
    end
    lgn_report::info($sformatf(
                     "hit and miss counters checked against %0d answered requests", checked));
  endfunction

  function void flip(int unsigned ram_id, int unsigned row, int unsigned bit_index);
    lgn_fault_pkg::flip(ram_id, row, bit_index);
  endfunction

  // ADDRESSES
  function int unsigned set_bits();
    return $clog2(sets);
  endfunction

  function int unsigned set_of_line(line_addr_t line);
    return int'(line) & (sets - 1);
  endfunction

  // The k-th line above base_tag that falls in the given slice and set
  function line_addr_t line_in(int unsigned slice, int unsigned set, int unsigned k,
                               int unsigned base_tag = 4096);
    int unsigned found = 0;
    for (int unsigned tag = base_tag;; tag++) begin
      line_addr_t line = (line_addr_t'(tag) << set_bits()) | line_addr_t'(set);
      if (int'(lgn_pkg::slice_of_line(line)) == slice) begin
        if (found == k) return line;
        found++;
      end
    end
  endfunction

  static function logic [lgn_pkg::ADDR_W-1:0] addr_of(line_addr_t line, int unsigned offset = 0);
    return {line, 6'(offset)};
  endfunction

  // RANDOM TRAFFIC
  lgn_tb_request writes_in_flight[line_addr_t][$];
  lgn_tb_request traffic_sent[$];

  function bit write_allowed(line_addr_t line, int unsigned port_index, int unsigned cls);
    if (!writes_in_flight.exists(line)) return 1'b1;
    while (writes_in_flight[line].size() != 0 && writes_in_flight[line][0].done)
    void'(writes_in_flight[line].pop_front());
    foreach (writes_in_flight[line][index]) begin
      lgn_tb_request other = writes_in_flight[line][index];
      if (!other.done && (other.port != port_index || other.cls() != cls)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function lgn_tb_request random_request(lgn_traffic_cfg cfg, int unsigned port_index);
    lgn_tb_request request;
    int unsigned choice = lgn_random::range(0, 99);
    line_addr_t line = cfg.address_base[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W] +
        line_addr_t'(lgn_random::range(
        0, cfg.address_lines - 1
    ));
    int unsigned part = cfg.parts[lgn_random::range(0, cfg.parts.size()-1)];
    int unsigned offset;
    int unsigned len;
    logic [lgn_pkg::OPC_W-1:0] opcode;

    if (cfg.conflict_sets != 0) begin
      int unsigned set = cfg.conflict_set_base + lgn_random::range(0, cfg.conflict_sets - 1);
      line =
          line_in(lgn_random::range(0, 7), set % sets, lgn_random::range(0, cfg.conflict_tags - 1));
    end
    if (cfg.hot_lines != 0 && lgn_random::percent(cfg.hot_percent))
      line = line_in(0, 5, lgn_random::range(0, cfg.hot_lines - 1));

    if (choice < cfg.read_percent) opcode = lgn_pkg::OPC_READ;
    else if (choice < cfg.read_percent + cfg.write_percent) opcode = lgn_pkg::OPC_WRITE;
    else opcode = lgn_pkg::OPC_STASH;
    if (opcode != lgn_pkg::OPC_READ && !write_allowed(line, port_index, 1))
      opcode = lgn_pkg::OPC_READ;

    if (opcode == lgn_pkg::OPC_READ) begin
      if (lgn_random::percent(cfg.two_beat_read_percent)) begin
        offset = lgn_random::range(0, 31);
        len = lgn_random::range(32 - offset, 63 - offset);
      end else begin
        offset = lgn_random::range(0, 63);
        len = lgn_random::range(0, (offset < 32 ? 31 : 63) - offset);
      end
    end else if (lgn_random::percent(cfg.full_line_percent)) begin
      offset = 0;
      len = 63;
    end else begin
      offset = lgn_random::range(0, 63);
      len = lgn_random::range(0, 63 - offset);
    end

    request = lgn_tb_request::make(opcode, addr_of(line, offset), len, part);
    if (request.is_write() && !request.full_line()) begin
      for (int index = 0; index < 64; index++)
      if (request.strobe[index] && lgn_random::percent(10)) request.strobe[index] = 0;
    end
    if (request.is_write() && lgn_random::percent(cfg.poison_percent))
      request.beat_poison[lgn_random::range(request.first_beat(), request.last_beat())] = 1'b1;

    if (lgn_random::percent(cfg.malformed_percent)) begin
      case (lgn_random::range(
          0, 2
      ))
        0: request.opcode = 4'(lgn_random::range(3, 15));
        1: begin
          request.addr[5:0] = 6'(lgn_random::range(1, 63));
          request.len = 64 - int'(request.addr[5:0]) +
              lgn_random::range(0, int'(request.addr[5:0]) - 1);
        end
        default: request.part = lgn_random::range(16, 255);
      endcase
      request.expect_error = 1'b1;
    end
    if (request.is_write() && !request.expect_error) writes_in_flight[line].push_back(request);
    return request;
  endfunction

  task traffic_on_port(lgn_traffic_cfg cfg, int unsigned port_index);
    for (int unsigned count = 0; count < cfg.requests_per_port; count++) begin
      lgn_tb_request request;
      while (port[port_index].outstanding_count() + port[port_index].pending.size() >=
             cfg.max_outstanding)
      @(posedge clock_vif.clk_i);
      request = random_request(cfg, port_index);
      port[port_index].send(request);
      traffic_sent.push_back(request);
      @(posedge clock_vif.clk_i);
    end
  endtask

  task random_traffic(lgn_traffic_cfg cfg);
    for (int unsigned index = 0; index < lgn_pkg::NUM_PORTS; index++) begin
      if (cfg.ports[index]) begin
        automatic int unsigned port_index = index;
        fork
          traffic_on_port(cfg, port_index);
        join_none
      end
    end
    wait fork;
    wait_ports_idle(drain_limit);
  endtask
endclass
