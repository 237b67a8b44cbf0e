// Quota and way mask rewrites under load, and exact victims under partition pressure
class lgn_test_part_load extends lgn_test_review_timing;
  // QUOTA REWRITES UNDER LOAD
  localparam int unsigned D = 8;  // drained, then raised before its drain ends
  localparam int unsigned Z = 12;  // quota zero
  localparam int unsigned O = 13;  // unlimited, hits and evicts the lines of Z
  localparam int unsigned D_LOW = 8;
  localparam int unsigned D_MID = 24;
  localparam int unsigned D_SETS = 32;  // sets 0 to 31
  localparam int unsigned D_TAGS = 4;  // lines per set, one per way of its mask
  localparam int unsigned Z_FIRST_SET = 32;
  localparam int unsigned Z_SETS = 32;  // sets 32 to 63, one line each
  localparam int unsigned Z_PROBE_SETS = 8;  // the last eight, kept out of the random traffic
  localparam int unsigned O_PRESSURE_SETS = 8;
  localparam int unsigned O_PRESSURE_TAGS = 12;
  localparam int unsigned O_FIRST_TAG = 8;
  localparam int unsigned LOAD_DEPTH = 8;
  localparam int unsigned WARM_UP = 300;
  localparam int unsigned GUARD = 16;  // cycles after a CMD write before samples are judged
  localparam int unsigned SETTLE_DELAY = 1000;  // after the raise
  localparam int unsigned RAISE_DELAY = 1500;  // when no drain has taken eight lines by then
  localparam int unsigned SETTLE_LIMIT = 30_000;
  localparam int unsigned QUIET_REQUESTS = 48;  // per port, with the zero quota settled

  // WAY MASK REWRITES UNDER LOAD
  localparam int unsigned HELD = 4;  // dirty lines in ways that no mask allows
  localparam int unsigned STREAM = 5;
  localparam int unsigned MASK_SETS = 8;  // sets 0 to 7
  localparam int unsigned HELD_LINES = 8;  // per set, in ways 0 to 7
  localparam int unsigned STREAM_FIRST_TAG = 8;
  localparam int unsigned STREAM_POOL = 16;  // lines per set
  localparam int unsigned NEW_FIRST_TAG = 32;
  localparam int unsigned NEW_TAGS = 4;  // per set and phase
  localparam int unsigned HELD_RAISE = 16;
  localparam int unsigned MASK_PHASE_CYCLES = 1200;

  // DRAIN ORDER UNDER HITS
  localparam int unsigned DRAINED_PARTS = 3;  // partitions 1 to 3, ways 0 to 11
  localparam int unsigned HIT_PART = 6;  // ways 12 to 15
  localparam int unsigned ORDER_SETS = 8;  // sets 0 to 7
  localparam int unsigned ORDER_LINES = 4;  // per set and partition, one per way of its mask

  // EXACT PRESSURE
  localparam int unsigned EXACT_PARTS = 5;
  localparam int unsigned EXACT_SETS = 4;  // sets 1 to 4, monitor sets of partitions 1 to 4
  localparam int unsigned REUSE_TAGS = 2;
  localparam int unsigned STREAM_TAGS = 12;
  localparam int unsigned WAVES = 40;  // per phase
  localparam int unsigned PHASES = 4;

  bit load_running;
  longint boundary_cycle[2];
  int d_after_raise[NUM_SLICES];
  int unsigned stream_count[NUM_SLICES];
  int unsigned edge_waves;  // waves with misses at or one below the quota in two slices or more
  int unsigned edge_misses;
  int unsigned stash_at_quota;
  int unsigned drained_lines;
  int unsigned drained_dirty;
  int unsigned held_mode;  // 0 silent, 1 hits, 2 and 3 hits and misses to new lines
  lgn_tb_request held_requests[$];
  lgn_tb_request first_new_requests[$];
  int unsigned first_new_reads[line_addr_t];
  int unsigned first_new_writes[line_addr_t];

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "part_quota_in_flight": set_budget(100, 0, SETTLE_LIMIT + 10_000);
      "part_mask_in_flight": set_budget(100, 0, 4 * MASK_PHASE_CYCLES + 10_000);
      "part_drain_order": set_budget(100, 0, SETTLE_LIMIT + 10_000);
      "part_exact_pressure", "part_exact_miss_aging":
      set_budget(PHASES * WAVES * 3, PHASES - 1, 20_000);
      default: set_budget(40, 0, 1000);
    endcase
    env.wait_ready();
    case (variant)
      "part_quota_in_flight": quota_in_flight();
      "part_mask_in_flight": mask_in_flight();
      "part_drain_order": drain_order();
      "part_exact_pressure": exact_pressure(1'b0);
      "part_exact_miss_aging": exact_pressure(1'b1);
      default: fail($sformatf("unknown partition load test %s", variant));
    endcase
  endtask

  // LINES
  function line_addr_t d_line(int unsigned slice, int unsigned index, int unsigned k);
    return env.line_in(slice, index, k);
  endfunction

  function line_addr_t z_line(int unsigned slice, int unsigned index, int unsigned k = 0);
    return env.line_in(slice, Z_FIRST_SET + index, k);
  endfunction

  // O uses Z's lines at even indexes, the odd ones are Z's alone
  static function bit z_shared(int unsigned index);
    return index % 2 == 0;
  endfunction

  function lgn_tb_request make_access(line_addr_t line, int unsigned part, int unsigned port,
                                      bit allow_write, bit allow_stash = 1'b1);
    lgn_tb_request request;
    int unsigned   choice = lgn_random::range(0, 99);
    if (!allow_write || !env.write_allowed(line, port, 1)) choice = 0;
    if (choice < 50) request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
    else if (choice < 70) request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
    else if (choice < 85 || !allow_stash) begin
      int unsigned offset = lgn_random::range(0, 40);
      request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 20, part);
    end else begin
      request = lgn_tb_request::make_stash(lgn_env::addr_of(line, 32), 31, part);
    end
    if (request.is_write()) note_write(line, request);
    return request;
  endfunction

  // A push onto an associative array element of another object does not compile in the
  // simulator, so the queue is copied out and back
  function void note_write(line_addr_t line, lgn_tb_request request);
    lgn_tb_request writes[$];
    if (env.writes_in_flight.exists(line)) writes = env.writes_in_flight[line];
    writes.push_back(request);
    env.writes_in_flight[line] = writes;
  endfunction

  function lgn_tb_request load_request(int unsigned port);
    int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
    int unsigned choice = lgn_random::range(0, 99);
    if (choice < 25)
      return make_access(
          d_line(
              slice, lgn_random::range(0, D_SETS - 1), lgn_random::range(0, D_TAGS - 1)
          ),
          D,
          port,
          1'b1
      );
    if (choice < 50)
      return make_access(
          z_line(slice, lgn_random::range(0, Z_SETS - Z_PROBE_SETS - 1)), Z, port, 1'b1
      );
    if (choice < 75)
      return make_access(
          z_line(slice, 2 * lgn_random::range(0, (Z_SETS - Z_PROBE_SETS) / 2 - 1)), O, port, 1'b1
      );
    return make_access(
        z_line(
            slice,
            2 * lgn_random::range(
                0, O_PRESSURE_SETS - 1
            ),
            O_FIRST_TAG + lgn_random::range(
                0, O_PRESSURE_TAGS - 1)
        ),
        O,
        port,
        1'b1
    );
  endfunction

  task load_traffic(int unsigned port);
    while (load_running) begin
      while (load_running && env.port[port].outstanding_count() + env.port[port].pending.size() >=
             LOAD_DEPTH)
      env.wait_cycles(1);
      if (!load_running) break;
      env.port[port].send(load_request(port));
      env.wait_cycles(1);
    end
  endtask

  // QUOTA REWRITES UNDER LOAD
  // Partition D holds 64 lines of ways 0 to 3 in every slice and Z 64 lines of ways 8 to
  // 15, and the eight ports keep D, Z and O misses and hits in flight with backpressure on
  // every AXI channel. O may allocate in ways 8 to 15 only and overfills eight of Z's sets,
  // so it evicts Z's lines but never D's. Under that load D's quota drops to 8 and Z's to
  // 0 at one boundary, and D's goes up to 24 at a second boundary once its drain has
  // begun. Right after the first boundary O reads and writes Z's lines in its last sets,
  // which the walk reaches late. The occupancies are read over APB throughout. Z's may
  // never rise again, D's may never rise while its drain to 8 runs, and after the raise
  // it may only fall towards 24 where it was above, and only rise up to 24 where it was
  // not. Once Z holds nothing, Z's reads and writes must each go to memory, one AR or AW
  // per request, and its occupancy must stay at zero.
  task quota_in_flight();
    lgn_tb_request loads[$];
    lgn_tb_request probes[$];
    int unsigned probe_reads_before[$];
    int unsigned probe_hits = 0;
    data_t value;
    bit slverr;

    env.regs.set_control(1'b0, 20, slverr);
    env.regs.set_way_mask(D, 16'h000F, slverr);
    env.regs.set_way_mask(Z, 16'hFF00, slverr);
    env.regs.set_way_mask(O, 16'hFF00, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();

    // Fill, with no set over 16 lines, so each slice holds every line
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < D_SETS; index++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          loads.push_back(make_access(d_line(slice, index, k), D, 0, 1'b1, 1'b0));
          env.port[loads.size()%NUM_PORTS].send(loads[$]);
        end
      end
      for (int unsigned index = 0; index < Z_SETS; index++) begin
        loads.push_back(make_access(z_line(slice, index), Z, 0, 1'b1, 1'b0));
        env.port[loads.size()%NUM_PORTS].send(loads[$]);
      end
    end
    wait_all(loads, "fill");
    env.drain();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      expect_counter(slice, CNT_OCC, D, 2 * D_SETS, "after the fill");
      expect_counter(slice, CNT_OCC, Z, Z_SETS, "after the fill");
      expect_counter(slice, CNT_OCC, O, 0, "after the fill");
    end

    foreach (env.mem[slice]) begin
      env.mem[slice].ar_ready_percent = 80;
      env.mem[slice].aw_ready_percent = 80;
      env.mem[slice].w_ready_percent  = 80;
      env.mem[slice].r_valid_percent  = 80;
      env.mem[slice].b_valid_percent  = 80;
    end
    foreach (env.port[index]) env.port[index].response_ready_percent = 90;

    load_running = 1'b1;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        load_traffic(port);
      join_none
    end
    env.wait_cycles(WARM_UP);

    // First boundary, then reads and writes of Z's last lines, which the walk reaches late
    env.regs.set_quota(D, D_LOW, slverr);
    env.regs.set_quota(Z, 0, slverr);
    if (slverr) fail("quota refused");
    env.regs.end_interval();
    boundary_cycle[0] = env.cycle;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = Z_SETS - Z_PROBE_SETS; index < Z_SETS; index++) begin
        line_addr_t line = z_line(slice, index);
        int unsigned part = z_shared(index) ? O : Z;
        bit write = index % 4 == 0;
        probe_reads_before.push_back(env.mem[slice].reads_of(line));
        if (write)
          probes.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 4), 27, part));
        else probes.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part));
        env.port[(slice+index)%NUM_PORTS].send(probes[$]);
      end
    end

    sample_through_drains();

    load_running = 1'b0;
    wait_all(probes, "access to a line of the zero-quota partition");
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();
    foreach (probes[index]) begin
      if (env.mem[probes[index].slice()].reads_of(
              probes[index].line()
          ) == probe_reads_before[index])
        probe_hits++;
    end
    lgn_report::info($sformatf(
                     "%0d of %0d accesses to the zero-quota partition's last lines after the boundary went without a fill",
                     probe_hits,
                     probes.size()
                     ));
    if (probe_hits == 0)
      fail(
          "every access to the zero-quota partition's last lines missed, so no hit on them was tested");

    quiet_zero_quota();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, D, value);
      if (d_after_raise[slice] > int'(D_MID) && value != D_MID)
        fail($sformatf(
             "slice %0d: partition %0d settled at %0d lines, expected its quota %0d, since it held %0d after the raise",
             slice,
             D,
             value,
             D_MID,
             d_after_raise[slice]
             ));
      if (d_after_raise[slice] <= int'(D_MID) && (int'(value) < d_after_raise[slice] || value > D_MID))
        fail($sformatf(
             "slice %0d: partition %0d settled at %0d lines, expected %0d to %0d",
             slice,
             D,
             value,
             d_after_raise[slice],
             D_MID
             ));
      expect_counter(slice, CNT_OCC, Z, 0, "at the end");
    end
    env.regs.check_record(0, 0, "request error record", -1, 0);

    // Lines and counters, without a walk of every set
    read_back_unallocated(Z);
    check_counters_of((1 << D) | (1 << Z) | (1 << O));
  endtask

  // Reads the occupancies of D and Z in every slice until Z is empty everywhere and D has
  // settled, raising D's quota once its drain has taken lines in some slice. This is the
  // only APB user while it runs, since a counter read takes two transfers.
  task sample_through_drains();
    int last_d[NUM_SLICES];
    int last_z[NUM_SLICES];
    int before_drop[NUM_SLICES];
    bit raised = 1'b0;
    int unsigned raised_above = 0;
    int unsigned rounds = 0;
    bit settled = 1'b0;
    bit slverr;

    foreach (last_d[slice]) begin
      last_d[slice] = -1;
      last_z[slice] = -1;
      before_drop[slice] = -1;
      d_after_raise[slice] = -1;
    end
    while (!settled) begin
      settled = raised && env.cycle > boundary_cycle[1] + SETTLE_DELAY;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        data_t  d;
        data_t  z;
        longint start = env.cycle;
        read_counter(slice, CNT_OCC, D, d);
        read_counter(slice, CNT_OCC, Z, z);
        if (start >= boundary_cycle[0] + GUARD) begin
          if (last_z[slice] >= 0 && int'(z) > last_z[slice])
            fail($sformatf(
                 "slice %0d: zero-quota partition %0d rose from %0d to %0d lines",
                 slice,
                 Z,
                 last_z[slice],
                 z
                 ));
          last_z[slice] = z;
          if (z != 0) settled = 1'b0;
        end
        if (!raised && start >= boundary_cycle[0] + GUARD) begin
          if (before_drop[slice] < 0) before_drop[slice] = d;
          if (int'(d) < int'(D_LOW) || (last_d[slice] >= 0 && int'(d) > last_d[slice]))
            fail($sformatf(
                 "slice %0d: partition %0d went from %0d to %0d lines while draining to quota %0d",
                 slice,
                 D,
                 last_d[slice],
                 d,
                 D_LOW
                 ));
          last_d[slice] = d;
        end else if (raised && start >= boundary_cycle[1] + GUARD) begin
          if (d_after_raise[slice] < 0) begin
            d_after_raise[slice] = d;
            if (int'(d) > int'(D_MID)) raised_above++;
          end else if (d_after_raise[slice] > int'(D_MID) &&
                       (int'(d) > last_d[slice] || int'(d) < int'(D_MID))) begin
            fail($sformatf(
                 "slice %0d: partition %0d went from %0d to %0d lines while draining to quota %0d",
                 slice,
                 D,
                 last_d[slice],
                 d,
                 D_MID
                 ));
          end else if (d_after_raise[slice] <= int'(D_MID) &&
                       (int'(d) < last_d[slice] || int'(d) > int'(D_MID))) begin
            fail($sformatf(
                 "slice %0d: partition %0d went from %0d to %0d lines below its raised quota %0d",
                 slice,
                 D,
                 last_d[slice],
                 d,
                 D_MID
                 ));
          end
          last_d[slice] = d;
          if (d_after_raise[slice] > int'(D_MID) && d != D_MID) settled = 1'b0;
        end else begin
          settled = 1'b0;
        end

        // Raise once a drain has taken lines, or after a while in any case
        if (!raised && before_drop[slice] >= 0 &&
            (int'(d) + 8 <= before_drop[slice] || env.cycle > boundary_cycle[0] + RAISE_DELAY)) begin
          env.regs.set_quota(D, D_MID, slverr);
          if (slverr) fail("quota refused");
          env.regs.end_interval();
          boundary_cycle[1] = env.cycle;
          raised = 1'b1;
          settled = 1'b0;
          lgn_report::info($sformatf(
                           "quota of partition %0d raised to %0d, slice %0d down from %0d to %0d lines",
                           D,
                           D_MID,
                           slice,
                           before_drop[slice],
                           d
                           ));
        end
      end
      rounds++;
      if (env.cycle > boundary_cycle[0] + SETTLE_LIMIT) begin
        fail($sformatf("drains not settled %0d cycles after the first boundary", SETTLE_LIMIT));
        foreach (last_d[slice])
        lgn_report::info($sformatf(
                         "slice %0d: partition %0d at %0d, partition %0d at %0d",
                         slice,
                         D,
                         last_d[slice],
                         Z,
                         last_z[slice]
                         ));
        break;
      end
    end
    lgn_report::info($sformatf(
                     "drains settled at cycle %0d after %0d sampling rounds, %0d slices above quota %0d at the raise",
                     env.cycle,
                     rounds,
                     raised_above,
                     D_MID
                     ));
    if (raised_above == 0)
      fail($sformatf(
           "no slice held more than %0d lines of partition %0d after the raise, so no drain was retargeted",
           D_MID,
           D
           ));
  endtask

  // LINE AND COUNTER CHECKS
  // Every line the test touched is read by a partition that cannot allocate, so a read
  // returns the slice's copy or memory's and no line moves. This stands in for a clean of
  // every line, whose walk would take most of the test's time at 512 sets.
  task read_back_unallocated(int unsigned part);
    lgn_tb_request reads[$];
    int unsigned writes_before = memory_writes();
    int unsigned reads_before = memory_reads();
    foreach (env.model.expected[line]) begin
      reads.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part));
      env.port[reads.size()%NUM_PORTS].send(reads[$]);
    end
    wait_all(reads, "read-back");
    env.drain();
    if (memory_writes() != writes_before)
      fail($sformatf(
           "read-back by partition %0d wrote %0d lines to memory",
           part,
           memory_writes() - writes_before
           ));
    lgn_report::info(
        $sformatf(
        "%0d lines read back, %0d of them from memory", reads.size(), memory_reads() - reads_before
        ));
  endtask

  // Hit and miss counters of the partitions in use, against the answered requests. The
  // other partitions make no request and are not read.
  task check_counters_of(bit [NUM_PARTS-1:0] parts);
    lgn_env::counter_table_t hits = '{default: 0};
    lgn_env::counter_table_t misses = '{default: 0};
    data_t value;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (!parts[part]) continue;
        read_counter(slice, CNT_HIT, part, value);
        hits[slice][part] = value;
        read_counter(slice, CNT_MISS, part, value);
        misses[slice][part] = value;
      end
    end
    env.check_lookup_counters(hits, misses);
  endtask

  // With Z empty in every slice, each read of a line that only Z uses takes one fill and
  // each write or stash one memory write, while D's traffic goes on beside it
  task quiet_zero_quota();
    line_addr_t lines[$];
    int unsigned reads_before[line_addr_t];
    int unsigned writes_before[line_addr_t];
    int unsigned reads_sent[line_addr_t];
    int unsigned writes_sent[line_addr_t];
    lgn_tb_request requests[$];
    int unsigned mismatches = 0;

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < Z_SETS; index++) begin
        if (!z_shared(index)) lines.push_back(z_line(slice, index));
        lines.push_back(z_line(slice, index, 1));
      end
    end
    foreach (lines[index]) begin
      line_addr_t line = lines[index];
      reads_before[line] = env.mem[slice_of_line(line)].reads_of(line);
      writes_before[line] = env.mem[slice_of_line(line)].writes_of(line);
      reads_sent[line] = 0;
      writes_sent[line] = 0;
    end

    for (int unsigned count = 0; count < QUIET_REQUESTS; count++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        lgn_tb_request request;
        if (lgn_random::percent(60)) begin
          line_addr_t line = lines[lgn_random::range(0, lines.size()-1)];
          request = make_access(line, Z, port, 1'b1);
          if (request.is_write()) writes_sent[line]++;
          else reads_sent[line]++;
        end else begin
          int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
          request = make_access(
              d_line(
                  slice, lgn_random::range(0, D_SETS - 1), lgn_random::range(0, D_TAGS - 1)
              ),
              D,
              port,
              1'b1
          );
        end
        env.port[port].send(request);
        requests.push_back(request);
      end
      env.wait_cycles(4);
    end
    wait_all(requests, "request beside the zero quota");
    env.drain();

    foreach (lines[index]) begin
      line_addr_t  line = lines[index];
      int unsigned reads = env.mem[slice_of_line(line)].reads_of(line) - reads_before[line];
      int unsigned writes = env.mem[slice_of_line(line)].writes_of(line) - writes_before[line];
      if (reads != reads_sent[line] || writes != writes_sent[line]) begin
        mismatches++;
        if (mismatches <= 10)
          fail($sformatf(
               "line %h of the zero-quota partition: %0d reads and %0d writes sent, %0d ARs and %0d AWs seen",
               line,
               reads_sent[line],
               writes_sent[line],
               reads,
               writes
               ));
      end
    end
    lgn_report::info($sformatf(
                     "%0d requests with the zero quota settled, %0d lines of the partition checked, %0d with other memory traffic",
                     requests.size(),
                     lines.size(),
                     mismatches
                     ));
  endtask

  // WAY MASK REWRITES UNDER LOAD
  // HELD holds dirty lines in ways 0 to 7 of sets 0 to 7 of every slice and STREAM reads
  // and writes lines of its own in ways 8 to 15. Under load on every port the masks move
  // so that no partition may allocate in ways 0 to 7 (HELD ways 12 to 15 with its
  // occupancy as quota, STREAM ways 8 to 11). HELD's lines must keep hitting, and its
  // misses must go to memory without allocation. A second boundary raises HELD's quota,
  // so it allocates over STREAM's lines in ways 12 to 15, never above the quota, and a
  // third gives STREAM ways 0 to 7, where it evicts HELD's dirty lines.
  task mask_in_flight();
    lgn_tb_request fill[$];
    int unsigned held_reads[line_addr_t];
    int unsigned held_writes[line_addr_t];
    int unsigned held_total = MASK_SETS * HELD_LINES;
    int unsigned moved;
    int unsigned evicted = 0;
    data_t held;
    data_t stream;
    bit slverr;

    env.regs.set_control(1'b0, 6, slverr);
    env.regs.set_way_mask(HELD, 16'h00FF, slverr);
    env.regs.set_way_mask(STREAM, 16'hFF00, slverr);
    env.regs.set_quota(Z, 0, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();

    // Fill, HELD's lines dirty
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned set = 0; set < MASK_SETS; set++) begin
        for (int unsigned k = 0; k < HELD_LINES; k++) begin
          line_addr_t line = env.line_in(slice, set, k);
          if (lgn_random::percent(50))
            fill.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line), 63, HELD));
          else
            fill.push_back(lgn_tb_request::make_write(
                           lgn_env::addr_of(line, lgn_random::range(0, 40)), 20, HELD));
          note_write(line, fill[$]);
          env.port[fill.size()%NUM_PORTS].send(fill[$]);
          fill.push_back(lgn_tb_request::make_read(
                         lgn_env::addr_of(env.line_in(slice, set, STREAM_FIRST_TAG + k)), 63, STREAM
                         ));
          env.port[fill.size()%NUM_PORTS].send(fill[$]);
        end
      end
    end
    wait_all(fill, "fill");
    env.drain();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      expect_counter(slice, CNT_OCC, HELD, held_total, "after the fill");
      expect_counter(slice, CNT_OCC, STREAM, held_total, "after the fill");
      for (int unsigned set = 0; set < MASK_SETS; set++) begin
        for (int unsigned k = 0; k < HELD_LINES; k++) begin
          line_addr_t line = env.line_in(slice, set, k);
          held_reads[line]  = env.mem[slice].reads_of(line);
          held_writes[line] = env.mem[slice].writes_of(line);
        end
      end
    end

    foreach (env.mem[slice]) begin
      env.mem[slice].ar_ready_percent = 80;
      env.mem[slice].aw_ready_percent = 80;
      env.mem[slice].w_ready_percent  = 80;
      env.mem[slice].r_valid_percent  = 80;
      env.mem[slice].b_valid_percent  = 80;
    end
    foreach (env.port[index]) env.port[index].response_ready_percent = 90;

    held_mode = 1;
    load_running = 1'b1;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        mask_traffic(port);
      join_none
    end
    sample_phase(MASK_PHASE_CYCLES / 2, "before the first boundary", held_total, held_total, 0,
                 held_total, held_total, 0, moved);

    // No mask allows ways 0 to 7, and HELD is at its quota
    env.regs.set_quota(HELD, held_total, slverr);
    env.regs.set_way_mask(HELD, 16'hF000, slverr);
    env.regs.set_way_mask(STREAM, 16'h0F00, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    held_mode = 2;
    sample_phase(MASK_PHASE_CYCLES, "after the first boundary", held_total, held_total, 0,
                 held_total, held_total, 0, moved);
    held_mode = 1;
    wait_all(first_new_requests, "miss at the quota");

    // Quota raised, so HELD allocates over STREAM's lines in ways 12 to 15
    env.regs.set_quota(HELD, held_total + HELD_RAISE, slverr);
    if (slverr) fail("quota refused");
    env.regs.end_interval();
    held_mode = 3;
    sample_phase(MASK_PHASE_CYCLES, "after the raise", held_total, held_total + HELD_RAISE, 1,
                 held_total - HELD_RAISE, held_total, -1, moved);
    if (moved == 0)
      fail($sformatf("partition %0d allocated in no slice after its quota was raised", HELD));
    held_mode = 0;
    wait_all(held_requests, "request of the held partition");
    foreach (held_reads[line]) begin
      int unsigned slice = slice_of_line(line);
      if (env.mem[slice].reads_of(
              line
          ) != held_reads[line] || env.mem[slice].writes_of(
              line
          ) != held_writes[line])
        fail($sformatf(
             "line %h of partition %0d went to memory while no mask allowed its way", line, HELD));
    end

    // STREAM may allocate in ways 0 to 7 again
    env.regs.set_way_mask(STREAM, 16'h00FF, slverr);
    if (slverr) fail("way mask refused");
    env.regs.end_interval();
    sample_phase(MASK_PHASE_CYCLES, "with ways 0 to 7 in the other mask", 0,
                 held_total + HELD_RAISE, -1, held_total - HELD_RAISE, 2 * held_total, 1, moved);
    load_running = 1'b0;
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();

    // Lines and memory traffic
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, HELD, held);
      read_counter(slice, CNT_OCC, STREAM, stream);
      if (held + stream != 2 * held_total)
        fail($sformatf(
             "slice %0d: partitions %0d and %0d hold %0d and %0d lines, expected %0d together",
             slice,
             HELD,
             STREAM,
             held,
             stream,
             2 * held_total
             ));
    end
    foreach (held_reads[line]) begin
      int unsigned slice = slice_of_line(line);
      int unsigned writes = env.mem[slice].writes_of(line) - held_writes[line];
      if (env.mem[slice].reads_of(line) != held_reads[line] || writes > 1)
        fail($sformatf(
             "line %h of partition %0d: %0d ARs and %0d AWs once another partition could evict it",
             line,
             HELD,
             env.mem[slice].reads_of(
                 line
             ) - held_reads[line],
             writes
             ));
      evicted += writes;
    end
    foreach (first_new_reads[line]) begin
      int unsigned slice = slice_of_line(line);
      if (env.mem[slice].reads_of(
              line
          ) != first_new_reads[line] || env.mem[slice].writes_of(
              line
          ) != first_new_writes[line])
        fail($sformatf(
             "line %h missed by partition %0d at its quota: %0d reads and %0d writes sent, %0d ARs and %0d AWs seen",
             line,
             HELD,
             first_new_reads[line],
             first_new_writes[line],
             env.mem[slice].reads_of(
                 line
             ),
             env.mem[slice].writes_of(
                 line
             )
             ));
    end
    lgn_report::info($sformatf(
                     "%0d requests of partition %0d, %0d lines missed at its quota, %0d of its lines written back once another partition could evict them",
                     held_requests.size(),
                     HELD,
                     first_new_reads.num(),
                     evicted
                     ));
    if (evicted == 0)
      fail($sformatf("partition %0d evicted none of the dirty lines of partition %0d", STREAM, HELD
           ));
    env.regs.check_record(0, 0, "request error record", -1, 0);

    read_back_unallocated(Z);
    check_counters_of((1 << HELD) | (1 << STREAM) | (1 << Z));
  endtask

  task mask_traffic(int unsigned port);
    while (load_running) begin
      while (load_running && env.port[port].outstanding_count() + env.port[port].pending.size() >=
             LOAD_DEPTH)
      env.wait_cycles(1);
      if (!load_running) break;
      env.port[port].send(mask_request(port));
      env.wait_cycles(1);
    end
  endtask

  function lgn_tb_request mask_request(int unsigned port);
    int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
    int unsigned set = lgn_random::range(0, MASK_SETS - 1);
    lgn_tb_request request;
    line_addr_t line;
    if (held_mode == 0 || lgn_random::percent(50)) begin
      line = env.line_in(slice, set, STREAM_FIRST_TAG + lgn_random::range(0, STREAM_POOL - 1));
      return make_access(line, STREAM, port, 1'b1);
    end
    if (held_mode == 1 || lgn_random::percent(60)) begin
      line = env.line_in(slice, set, lgn_random::range(0, HELD_LINES - 1));
      request = make_access(line, HELD, port, 1'b1);
    end else begin
      line = env.line_in(
          slice,
          set,
          NEW_FIRST_TAG + (held_mode - 2) * NEW_TAGS + lgn_random::range(
              0, NEW_TAGS - 1)
      );
      request = make_access(line, HELD, port, 1'b1);
      if (held_mode == 2) begin
        if (!first_new_reads.exists(line)) begin
          first_new_reads[line]  = 0;
          first_new_writes[line] = 0;
        end
        if (request.is_write()) first_new_writes[line]++;
        else first_new_reads[line]++;
        first_new_requests.push_back(request);
      end
    end
    held_requests.push_back(request);
    return request;
  endfunction

  // Reads both occupancies in every slice for the given cycles, from GUARD cycles after the
  // boundary on. Each must stay within its bounds and move only in its direction (1 up, -1
  // down, 0 either way). moved counts the slices in which HELD's changed.
  task sample_phase(longint cycles, string phase, int held_low, int held_high, int held_trend,
                    int stream_low, int stream_high, int stream_trend, output int unsigned moved);
    int held_first[NUM_SLICES];
    int held_last[NUM_SLICES];
    int stream_last[NUM_SLICES];
    int held_range[2] = '{-1, -1};
    int stream_range[2] = '{-1, -1};
    int unsigned judged = 0;
    longint start = env.cycle;
    foreach (held_last[slice]) begin
      held_first[slice]  = -1;
      held_last[slice]   = -1;
      stream_last[slice] = -1;
    end
    while (env.cycle < start + cycles) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        data_t  held;
        data_t  stream;
        longint sample = env.cycle;
        read_counter(slice, CNT_OCC, HELD, held);
        read_counter(slice, CNT_OCC, STREAM, stream);
        if (sample < start + GUARD) continue;
        judge_occupancy(phase, slice, HELD, held, held_last[slice], held_low, held_high,
                        held_trend);
        judge_occupancy(phase, slice, STREAM, stream, stream_last[slice], stream_low, stream_high,
                        stream_trend);
        if (held_first[slice] < 0) held_first[slice] = held;
        held_last[slice]   = held;
        stream_last[slice] = stream;
        if (judged == 0 || int'(held) < held_range[0]) held_range[0] = held;
        if (judged == 0 || int'(held) > held_range[1]) held_range[1] = held;
        if (judged == 0 || int'(stream) < stream_range[0]) stream_range[0] = stream;
        if (judged == 0 || int'(stream) > stream_range[1]) stream_range[1] = stream;
        judged++;
      end
    end
    moved = 0;
    foreach (held_last[slice]) if (held_last[slice] != held_first[slice]) moved++;
    lgn_report::info($sformatf(
                     "%s: %0d samples, partition %0d at %0d to %0d lines, partition %0d at %0d to %0d, %0d slices moved",
                     phase,
                     judged,
                     HELD,
                     held_range[0],
                     held_range[1],
                     STREAM,
                     stream_range[0],
                     stream_range[1],
                     moved
                     ));
  endtask

  function void judge_occupancy(string phase, int unsigned slice, int unsigned part, int value,
                                int last, int low, int high, int trend);
    if (value < low || value > high)
      fail($sformatf(
           "%s: slice %0d partition %0d holds %0d lines, expected %0d to %0d",
           phase,
           slice,
           part,
           value,
           low,
           high
           ));
    else if (last >= 0 && ((trend > 0 && value < last) || (trend < 0 && value > last)))
      fail($sformatf(
           "%s: slice %0d partition %0d went from %0d to %0d lines", phase, slice, part, last, value
           ));
  endfunction

  // DRAIN ORDER UNDER HITS
  // Partitions 1, 2 and 3 each hold four lines, some dirty, in their own four ways of sets
  // 0 to 7 of every slice, and HIT_PART fills the last four ways. While every port sends
  // hits of HIT_PART's lines, one boundary sets the three quotas to 8, 16 and 24 lines.
  // Nothing else allocates or evicts in those ways, so each drain must follow walk order
  // exactly and keep the partition's lines of its last sets, and the drains must run one
  // after another, lowest partition first. The occupancies are read in every slice, the
  // higher partition first, so a drain seen started means that the lower partition's
  // drain had ended.
  function int unsigned order_quota(int unsigned part);
    return part * ORDER_SETS;
  endfunction

  function line_addr_t order_line(int unsigned slice, int unsigned part, int unsigned set,
                                  int unsigned k);
    return env.line_in(slice, set, part * ORDER_LINES + k);
  endfunction

  task drain_order();
    lgn_tb_request fill[$];
    bit dirty[line_addr_t];
    bit evicted[line_addr_t];
    int unsigned owner[line_addr_t];
    int last[NUM_SLICES][DRAINED_PARTS + 1];
    int unsigned writes_before[line_addr_t];
    int unsigned reads_before[line_addr_t];
    int unsigned full = ORDER_SETS * ORDER_LINES;
    int unsigned drained = 0;
    int unsigned dirty_drained = 0;
    int unsigned rounds = 0;
    int unsigned overlaps = 0;
    bit settled = 1'b0;
    longint boundary;
    bit slverr;

    env.regs.set_control(1'b0, 20, slverr);
    for (int unsigned part = 1; part <= DRAINED_PARTS + 1; part++) begin
      int unsigned mask_part = (part > DRAINED_PARTS) ? HIT_PART : part;
      env.regs.set_way_mask(mask_part, 16'h000F << (4 * (part - 1)), slverr);
    end
    env.regs.set_quota(Z, 0, slverr);
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();

    // Fill, half of the drained partitions' lines dirty
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned set = 0; set < ORDER_SETS; set++) begin
        for (int unsigned k = 0; k < ORDER_LINES; k++) begin
          for (int unsigned part = 1; part <= DRAINED_PARTS; part++) begin
            line_addr_t line = order_line(slice, part, set, k);
            owner[line]   = part;
            evicted[line] = set < ORDER_SETS - order_quota(part) / ORDER_LINES;
            dirty[line]   = lgn_random::percent(50);
            if (dirty[line]) begin
              fill.push_back(lgn_tb_request::make_write(
                             lgn_env::addr_of(line, lgn_random::range(0, 40)), 20, part));
              note_write(line, fill[$]);
            end else begin
              fill.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part));
            end
            env.port[fill.size()%NUM_PORTS].send(fill[$]);
          end
          fill.push_back(make_access(
                         order_line(slice, DRAINED_PARTS + 1, set, k), HIT_PART, 0, 1'b1, 1'b0));
          env.port[fill.size()%NUM_PORTS].send(fill[$]);
        end
      end
    end
    wait_all(fill, "fill");
    env.drain();
    foreach (dirty[line]) begin
      writes_before[line] = env.mem[slice_of_line(line)].writes_of(line);
      reads_before[line]  = env.mem[slice_of_line(line)].reads_of(line);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned part = 1; part <= DRAINED_PARTS; part++)
      expect_counter(slice, CNT_OCC, part, full, "after the fill");
      expect_counter(slice, CNT_OCC, HIT_PART, full, "after the fill");
    end

    foreach (env.mem[slice]) begin
      env.mem[slice].ar_ready_percent = 80;
      env.mem[slice].aw_ready_percent = 80;
      env.mem[slice].w_ready_percent  = 80;
      env.mem[slice].b_valid_percent  = 80;
    end
    foreach (env.port[index]) env.port[index].response_ready_percent = 90;
    load_running = 1'b1;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        hit_traffic(port);
      join_none
    end
    env.wait_cycles(WARM_UP);

    for (int unsigned part = 1; part <= DRAINED_PARTS; part++)
      env.regs.set_quota(part, order_quota(part), slverr);
    if (slverr) fail("quota refused");
    env.regs.end_interval();
    boundary = env.cycle;

    // Occupancies, the higher partition read first
    foreach (last[slice, part]) last[slice][part] = full;
    while (!settled) begin
      settled = 1'b1;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        data_t value[DRAINED_PARTS + 1];
        longint start = env.cycle;
        for (int unsigned part = DRAINED_PARTS; part >= 1; part--)
        read_counter(slice, CNT_OCC, part, value[part]);
        if (start < boundary + GUARD) begin
          settled = 1'b0;
          continue;
        end
        for (int unsigned part = 1; part <= DRAINED_PARTS; part++) begin
          if (value[part] < order_quota(part) || int'(value[part]) > last[slice][part])
            fail($sformatf(
                 "slice %0d: partition %0d went from %0d to %0d lines while draining to %0d",
                 slice,
                 part,
                 last[slice][part],
                 value[part],
                 order_quota(
                     part
                 )
                 ));
          if (value[part] != order_quota(part)) settled = 1'b0;
          if (part > 1 && value[part] < full && value[part-1] != order_quota(part - 1))
            fail($sformatf(
                 "slice %0d: partition %0d held %0d lines after partition %0d had begun its drain",
                 slice,
                 part - 1,
                 value[part-1],
                 part
                 ));
          if (part > 1 && value[part] < full && value[part] > order_quota(
                  part
              ) && value[part-1] == order_quota(
                  part - 1
              ))
            overlaps++;
          last[slice][part] = value[part];
        end
      end
      rounds++;
      if (env.cycle > boundary + SETTLE_LIMIT) begin
        fail($sformatf("drains not settled %0d cycles after the boundary", SETTLE_LIMIT));
        break;
      end
    end
    lgn_report::info($sformatf(
                     "drains settled at cycle %0d after %0d sampling rounds, %0d samples inside a later drain",
                     env.cycle,
                     rounds,
                     overlaps
                     ));
    if (overlaps == 0) fail("no sample fell inside the drain of partition 2 or 3");
    load_running = 1'b0;
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();

    // Walk order: every dirty line of the first sets written back once, none of the last
    foreach (dirty[line]) begin
      int unsigned slice = slice_of_line(line);
      int unsigned writes = env.mem[slice].writes_of(line) - writes_before[line];
      if (writes != int'(evicted[line] && dirty[line]))
        fail($sformatf(
             "line %h of partition %0d in set %0d, %s and %s, written back %0d times",
             line,
             owner[line],
             env.set_of_line(
                 line
             ),
             evicted[line] ? "drained" : "kept",
             dirty[line] ? "dirty" : "clean",
             writes
             ));
      drained += evicted[line];
      dirty_drained += evicted[line] && dirty[line];
    end
    lgn_report::info($sformatf(
                     "%0d lines drained in walk order, %0d of them dirty", drained, dirty_drained));
    env.regs.check_record(0, 0, "request error record", -1, 0);

    // The read-back takes the drained lines from memory and the kept ones from the slice
    read_back_unallocated(Z);
    foreach (dirty[line]) begin
      int unsigned slice = slice_of_line(line);
      int unsigned reads = env.mem[slice].reads_of(line) - reads_before[line];
      if (reads != int'(evicted[line]))
        fail($sformatf(
             "line %h of partition %0d in set %0d, %s, read from memory %0d times",
             line,
             owner[line],
             env.set_of_line(
                 line
             ),
             evicted[line] ? "drained" : "kept",
             reads
             ));
    end
    check_counters_of((1 << 1) | (1 << 2) | (1 << 3) | (1 << HIT_PART) | (1 << Z));
  endtask

  task hit_traffic(int unsigned port);
    while (load_running) begin
      while (load_running && env.port[port].outstanding_count() + env.port[port].pending.size() >=
             LOAD_DEPTH)
      env.wait_cycles(1);
      if (!load_running) break;
      env.port[port].send(make_access(
                          order_line(
                              lgn_random::range(
                                  0, NUM_SLICES - 1
                              ),
                              DRAINED_PARTS + 1,
                              lgn_random::range(
                                  0, ORDER_SETS - 1
                              ),
                              lgn_random::range(
                                  0, ORDER_LINES - 1)
                          ),
                          HIT_PART,
                          port,
                          1'b1
                          ));
      env.wait_cycles(1);
    end
  endtask

  // EXACT PRESSURE
  // Every slice gets one request of a wave, and the eight are sent in one cycle on eight
  // ports, so quota edges are crossed in the same cycle in different slices. Five
  // partitions share four sets of every slice under small quotas and masks, with stashes,
  // partial and full writes and reads, and a third of the waves give every slice a miss of
  // one partition to a new line. Every AXI channel has backpressure and the ports hold
  // their response ready low at times. The model predicts every hit, miss, dirty victim
  // and write without allocation. Between phases the quotas, masks and stash enables are
  // rewritten with the slices quiet, the drains that follow are predicted in walk order,
  // and every occupancy counter is compared with the model.
  task exact_pressure(bit miss_aging);
`ifdef LGN_REPL_MODEL
    bit slverr;
    env.regs.set_control(miss_aging, 5, slverr);
    if (slverr) fail("configuration write refused");
    configure(0);
    env.regs.end_interval();
    env.model.exact = 1;

    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 8;
      env.mem[slice].latency_max = 40;
      env.mem[slice].ar_ready_percent = 60;
      env.mem[slice].aw_ready_percent = 60;
      env.mem[slice].w_ready_percent = 70;
      env.mem[slice].r_valid_percent = 70;
      env.mem[slice].b_valid_percent = 60;
    end
    foreach (env.port[index]) env.port[index].response_ready_percent = 70;

    for (int unsigned phase = 0; phase < PHASES && lgn_report::failures == 0; phase++) begin
      for (int unsigned wave = 0; wave < WAVES && lgn_report::failures == 0; wave++)
      run_wave(phase * WAVES + wave);
      void'(env.model.exact_step_clean($sformatf("phase %0d", phase)));
      compare_occupancy($sformatf("end of phase %0d", phase));
      if (phase + 1 < PHASES) begin
        configure(phase + 1);
        env.regs.end_interval();
        drain_all($sformatf("drains after phase %0d", phase));
      end
    end
    env.drain();
    lgn_report::info($sformatf(
                     "%0d predictions, %0d hits, %0d misses, %0d write-backs",
                     env.model.predictions,
                     env.model.predicted_hits,
                     env.model.predicted_misses,
                     env.model.predicted_writebacks
                     ));
    lgn_report::info($sformatf(
                     "%0d misses at or one below the quota, in %0d waves with two or more, %0d stashes allocating at the quota, %0d lines drained, %0d of them dirty",
                     edge_misses,
                     edge_waves,
                     stash_at_quota,
                     drained_lines,
                     drained_dirty
                     ));
    if (edge_waves == 0) fail("no wave had quota edges in two slices");
    if (stash_at_quota == 0) fail("no stash allocated at its partition's quota");
    if (drained_dirty == 0) fail("no drain wrote a dirty line back");
    check_all_counters();
    void'(env.model.exact_step_clean("end"));
    check_lines_exact();
`else
    fail("this test needs the replacement model, which is not compiled in");
`endif
  endtask

`ifdef LGN_REPL_MODEL
  // Phase 0 sets the starting configuration, later phases lower quotas below the
  // occupancy, raise them, set one to zero and move the masks and stash enables
  task configure(int unsigned phase);
    bit slverr;
    case (phase)
      0: begin
        env.regs.set_quota(1, 6, slverr);
        env.regs.set_way_mask(1, 16'h00FF, slverr);
        env.regs.set_quota(2, 4, slverr);
        env.regs.set_stash_enable(2, 1'b1);
        env.regs.set_quota(3, 10, slverr);
        env.regs.set_way_mask(3, 16'h0FF0, slverr);
        env.regs.set_quota(4, 3, slverr);
        env.regs.set_way_mask(4, 16'h8001, slverr);
        env.regs.set_stash_enable(4, 1'b1);
      end
      1: begin
        env.regs.set_quota(1, 2, slverr);
        env.regs.set_quota(3, 0, slverr);
        env.regs.set_quota(0, 20, slverr);
      end
      2: begin
        env.regs.set_quota(1, 9, slverr);
        env.regs.set_quota(3, 5, slverr);
        env.regs.set_quota(2, 1, slverr);
        env.regs.set_way_mask(4, 16'h00F0, slverr);
        env.regs.set_quota(0, 8, slverr);
      end
      default: begin
        env.regs.set_stash_enable(2, 1'b0);
        env.regs.set_quota(2, 12, slverr);
        env.regs.set_quota(4, 0, slverr);
        env.regs.set_quota(0, 'h7FFF_FFFF, slverr);
        env.regs.set_way_mask(1, 16'hFF00, slverr);
      end
    endcase
    if (slverr) fail($sformatf("configuration of phase %0d refused", phase));
  endtask

  function lgn_tb_request exact_request(int unsigned slice, int unsigned part, bit stream);
    int unsigned set = 1 + lgn_random::range(0, EXACT_SETS - 1);
    int unsigned tag;
    int unsigned kind = lgn_random::range(0, 99);
    line_addr_t  line;
    if (stream) begin
      tag = 600 + stream_count[slice];
      stream_count[slice]++;
    end else if (lgn_random::percent(70)) begin
      tag = part * 100 + lgn_random::range(0, REUSE_TAGS - 1);
    end else begin
      tag = part * 100 + REUSE_TAGS + lgn_random::range(0, STREAM_TAGS - 1);
    end
    line = env.line_in(slice, set, tag);
    if (kind < 45) return lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
    if (kind < 65) return lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
    if (kind < 80)
      return lgn_tb_request::make_write(lgn_env::addr_of(line, lgn_random::range(0, 40)), 20, part);
    return lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, part);
  endfunction

  task run_wave(int unsigned wave);
    lgn_tb_request requests[NUM_SLICES];
    bit one_part = lgn_random::range(0, 2) == 0;
    int unsigned part = lgn_random::range(0, EXACT_PARTS - 1);
    string step = $sformatf("wave %0d", wave);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      requests[slice] =
          exact_request(slice, one_part ? part : lgn_random::range(0, EXACT_PARTS - 1), one_part);
    end
    count_edges(requests);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      env.port[(slice+wave)%NUM_PORTS].send(requests[slice]);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      expect_response(requests[slice], requests[slice].is_write() ? RSP_ACK : RSP_DATA, $sformatf(
                      "%s, slice %0d", step, slice));
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) settle_slice(slice, step);
  endtask

  // Misses that allocate at the quota or one line below it, from the model before the wave
  function void count_edges(lgn_tb_request requests[NUM_SLICES]);
    int unsigned edges = 0;
    foreach (requests[slice]) begin
      lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
      int unsigned part = requests[slice].part;
      bit stash = requests[slice].opcode == OPC_STASH;
      if (repl.lookup(requests[slice].line()) >= 0) continue;
      if (stash && !repl.active.stash_en[part]) continue;
      if (repl.parts[part].occupancy + 1 < repl.active.quota[part]) continue;
      edges++;
      if (stash && repl.at_quota(PART_W'(part))) stash_at_quota++;
    end
    edge_misses += edges;
    if (edges >= 2) edge_waves++;
  endfunction

  // Every predicted write-back of the slice has had its B
  task settle_slice(int unsigned slice, string step);
    longint start = env.cycle;
    while (!env.mem[slice].idle() || env.model.writebacks_awaited(
        slice
    ) != 0) begin
      env.wait_cycles(1);
      if (env.cycle - start > 64 * request_time()) begin
        fail($sformatf(
             "%s: slice %0d memory not idle after %0d cycles (%s)",
             step,
             slice,
             env.cycle - start,
             env.mem[slice].describe()
             ));
        return;
      end
    end
  endtask

  // Drains in walk order in the model, lowest partition first, each evicting the
  // partition's lines while it is over its new quota. A dirty line is written back.
  task drain_all(string step);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
      for (int unsigned part = 0; part < EXACT_PARTS; part++) begin
        if (!repl.over_quota(PART_W'(part))) continue;
        wait_occupancy(slice, part, repl.active.quota[part], step);
        for (int unsigned set = 0; set < env.sets && repl.over_quota(PART_W'(part)); set++) begin
          for (int unsigned way = 0; way < NUM_WAYS && repl.over_quota(PART_W'(part)); way++) begin
            lgn_repl_model_pkg::repl_way_t entry = repl.way_state(set, way);
            if (!entry.valid || entry.part != PART_W'(part)) continue;
            if (repl.dirty[set*NUM_WAYS+way]) begin
              env.model.expect_aw(repl.line_at(set, way));
              drained_dirty++;
            end
            repl.invalidate(set, way);
            drained_lines++;
          end
        end
      end
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) settle_slice(slice, step);
    void'(env.model.exact_step_clean(step));
    compare_occupancy(step);
  endtask

  // Memory must hold every line that the model does not hold dirty, and each dirty line
  // must read back as the model has it, with no memory traffic
  task check_lines_exact();
    lgn_tb_request reads[$];
    int unsigned compared = 0;
    int unsigned writes_before = memory_writes();
    int unsigned reads_before = memory_reads();
    env.model.exact = 0;
    foreach (env.model.expected[line]) begin
      lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice_of_line(line)];
      int way = repl.lookup(line);
      if (way >= 0 && repl.dirty[repl.set_of(line)*NUM_WAYS+way]) begin
        reads.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
        env.port[reads.size()%NUM_PORTS].send(reads[$]);
      end else begin
        memory_matches(line, "memory after the last phase");
        compared++;
      end
    end
    wait_all(reads, "read of a dirty line after the last phase");
    env.drain();
    if (memory_writes() != writes_before || memory_reads() != reads_before)
      fail($sformatf(
           "reads of dirty lines after the last phase made %0d ARs and %0d AWs",
           memory_reads() - reads_before,
           memory_writes() - writes_before
           ));
    lgn_report::info(
        $sformatf("%0d lines compared in memory, %0d dirty lines read back", compared, reads.size()
        ));
  endtask

  task compare_occupancy(string step);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      for (int unsigned part = 0; part < EXACT_PARTS; part++) expect_occupancy(slice, part, step);
  endtask

  task check_all_counters();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned part = 0; part < EXACT_PARTS; part++) begin
        expect_counter(slice, CNT_HIT, part, env.model.repl[slice].hit_count[part], "end");
        expect_counter(slice, CNT_MISS, part, env.model.repl[slice].miss_count[part], "end");
      end
    end
  endtask
`endif
endclass
