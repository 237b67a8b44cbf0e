// One request per slice in flight, so the replacement model predicts every hit, miss
// and dirty victim of the design
class lgn_test_exact extends lgn_test;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  string variant;
  int unsigned requests_per_slice = 120;
  int unsigned sets_used = 3;
  int unsigned tags_used = 24;
  int unsigned parts[$] = '{0, 1, 2};
  int unsigned streamer = 16;  // a partition that only misses, 16 for none
  int unsigned next_port;
  int unsigned cycles_per_request = 1000;  // budget per serial request, see run()

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  // STEPS
  // The specification's response bound for the memory latency the bench is set to. The
  // latency seen grows with a burst that never ends, so it cannot bound a wait for one.
  function longint response_bound();
    longint latency = 0;
    foreach (env.mem[slice]) begin
      if (env.mem[slice].latency_max + 8 > latency) latency = env.mem[slice].latency_max + 8;
      if (env.mem[slice].write_latency_max + 8 > latency)
        latency = env.mem[slice].write_latency_max + 8;
    end
    return 64 * (2 * latency + 128);
  endfunction

  function bit stopped();
    return lgn_report::failures != 0;
  endfunction

  // Wait until every predicted write-back of the slice has had its B. A read that met
  // its line in the write-back buffer is no lookup that the model can predict.
  task settle(int unsigned slice, string step);
    longint start = env.cycle;
    while (!env.mem[slice].idle() || env.model.writebacks_awaited(
        slice
    ) != 0) begin
      env.wait_cycles(1);
      if (env.cycle - start > response_bound()) begin
        fail($sformatf(
             "%s: slice %0d memory not idle %0d cycles after the response (%s)",
             step,
             slice,
             env.cycle - start,
             env.mem[slice].describe()
             ));
        return;
      end
    end
  endtask

  task issue(lgn_tb_request request, string step);
    int unsigned port_index = next_port;
    longint start = env.cycle;
    next_port = (next_port + 1) % NUM_PORTS;
    if (stopped()) return;
    env.port[port_index].send(request);
    while (!request.done) begin
      env.wait_cycles(1);
      if (env.cycle - start > response_bound()) begin
        fail($sformatf(
             "%s: %s got no response in %0d cycles (%s)",
             step,
             request.describe(),
             env.cycle - start,
             env.mem[request.slice()].describe()
             ));
        return;
      end
    end
    if (request.dropped) begin
      fail($sformatf("%s: %s got no response", step, request.describe()));
      return;
    end
    settle(request.slice(), step);
  endtask

  // One full-line write or a read of the k-th test line of a set
  task touch(int unsigned slice, int unsigned set, int unsigned k, int unsigned part, bit write,
             string step);
    line_addr_t line = env.line_in(slice, set, k);
    lgn_tb_request request;
    if (write) request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
    else request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
    issue(request, step);
  endtask

  // A set that is no monitor set of the given partitions
  function int unsigned plain_set(int unsigned first, int unsigned avoid[$]);
    for (int unsigned set = first; set < env.sets; set++) begin
      bit clash = 1'b0;
      if (is_monitor_set(32'(set), env.set_bits())) begin
        foreach (avoid[index]) if (int'(monitor_part(set[8:0])) == avoid[index]) clash = 1'b1;
      end
      if (!clash) return set;
    end
    fail("no set outside the monitor sets of the test partitions");
    return first;
  endfunction

  // RANDOM STREAM
  task slice_stream(int unsigned slice);
    for (int unsigned count = 0; count < requests_per_slice && !stopped(); count++) begin
      // Sets 1 and 2 are monitor sets of partitions 1 and 2, set 3 of none in use
      int unsigned set = 1 + lgn_random::range(0, sets_used - 1);
      int unsigned part = parts[lgn_random::range(0, parts.size()-1)];
      line_addr_t line;
      lgn_tb_request request;
      int unsigned kind = lgn_random::range(0, 99);
      int unsigned tag;

      // Partitions reuse a few lines of their own and stream through the rest
      if (part != streamer && lgn_random::percent(60)) tag = part * 100 + lgn_random::range(0, 5);
      else if (part == streamer) tag = part * 100 + 6 + count;
      else tag = part * 100 + 6 + lgn_random::range(0, tags_used - 1);
      line = env.line_in(slice, set % env.sets, tag);
      if (kind < 55) begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
      end else if (kind < 75) begin
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
      end else if (kind < 90) begin
        int unsigned offset = lgn_random::range(0, 40);
        request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 20, part);
      end else begin
        request = lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, part);
      end
      issue(request, $sformatf("slice %0d request %0d", slice, count));
      if (count % 40 == 39)
        lgn_report::info($sformatf("slice %0d: %0d requests done", slice, count + 1));
    end
  endtask

  task all_slices(int unsigned first_slice = 0, int unsigned slices = NUM_SLICES);
    for (int unsigned slice = first_slice; slice < first_slice + slices; slice++) begin
      automatic int unsigned stream_slice = slice;
      fork
        slice_stream(stream_slice);
      join_none
    end
    wait fork;
  endtask

  // MAIN
  virtual task run();
    bit slverr;
    int unsigned serial_requests;
    env.wait_ready();

    case (variant)
      "access": env.regs.set_control(1'b0, 4, slverr);
      "miss": env.regs.set_control(1'b1, 4, slverr);
      "masks": begin
        env.regs.set_control(1'b0, 5, slverr);
        env.regs.set_way_mask(1, 16'h00FF, slverr);
        env.regs.set_way_mask(2, 16'h0F0F, slverr);
      end
      "quota": begin
        env.regs.set_control(1'b1, 4, slverr);
        env.regs.set_quota(1, 3, slverr);
        env.regs.set_stash_enable(2, 1'b1);
      end
      "pause": env.regs.set_control(1'b0, 4, slverr);
      "gap_zero": env.regs.set_control(1'b1, 24, slverr);
      "rollover": env.regs.set_control(1'b0, 24, slverr);
      "pause_reuse": env.regs.set_control(1'b0, 5, slverr);
      default: fail($sformatf("unknown exact variant %s", variant));
    endcase
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    env.model.exact = 1;

    // Requests of one slice run one after another, and each one with its fill and
    // write-back takes a few hundred cycles, so 1000 cycles each is the budget. A single
    // request that exceeds the specification's response bound fails on its own.
    serial_requests = (variant == "pause") ? 3 * requests_per_slice : requests_per_slice;
    if (variant == "gap_zero" || variant == "rollover" || variant == "pause_reuse")
      serial_requests = 200;
    env.cycle_limit = env.cycle + longint'(serial_requests) * cycles_per_request + 20_000;

    case (variant)
      "pause": begin
        // Partition 0 reuses and then goes quiet while partition 1 streams
        streamer = 1;
        parts = '{0, 1};
        all_slices(0, 2);
        parts = '{1};
        all_slices(0, 2);
        parts = '{0, 1};
        all_slices(0, 2);
      end
      "gap_zero": gap_zero();
      "rollover": rollover();
      "pause_reuse": pause_reuse();
      default: all_slices();
    endcase
    env.drain();
    lgn_report::info($sformatf(
                     "%0d predictions, %0d hits, %0d misses, %0d write-backs",
                     env.model.predictions,
                     env.model.predicted_hits,
                     env.model.predicted_misses,
                     env.model.predicted_writebacks
                     ));
    if (env.model.predictions == 0) fail("no prediction was made");
    if (!stopped()) check_counters();
  endtask

  // PROBES
  // A miss by probe_part must take the model's victim, and the victim must differ from the
  // one it would take if partition part had wrong_phg, or the probe shows nothing
  task probe(int unsigned slice, int unsigned set, int unsigned k, int unsigned probe_part,
             int unsigned part, int unsigned wrong_phg, string step);
`ifdef LGN_REPL_MODEL
    int right_way = env.model.repl[slice].victim_with_phg(
        set, probe_part, part, env.model.repl[slice].parts[part].phg
    );
    int wrong_way = env.model.repl[slice].victim_with_phg(set, probe_part, part, wrong_phg);
    if (right_way < 0 || right_way == wrong_way) begin
      fail($sformatf(
           "%s: the probe does not tell PHG %0d from %0d (ways %0d and %0d)",
           step,
           env.model.repl[slice].parts[part].phg,
           wrong_phg,
           right_way,
           wrong_way
           ));
      return;
    end
    lgn_report::info($sformatf(
                     "%s: slice %0d set %0d victim line %h, with PHG %0d line %h",
                     step,
                     slice,
                     set,
                     env.model.repl[slice].line_at(
                         set, right_way
                     ),
                     wrong_phg,
                     env.model.repl[slice].line_at(
                         set, wrong_way
                     )
                     ));
    touch(slice, set, k, probe_part, 1'b1, step);
    void'(env.model.exact_step_clean(step));
`endif
  endtask

  function void expect_phg(int unsigned slice, int unsigned part, int unsigned phg, string step);
`ifdef LGN_REPL_MODEL
    if (int'(env.model.repl[slice].parts[part].phg) != phg)
      fail($sformatf(
           "%s: model PHG of partition %0d is %0d, the scenario needs %0d",
           step,
           part,
           env.model.repl[slice].parts[part].phg,
           phg
           ));
`endif
  endfunction

  // DR-12: in miss mode a partition that reuses its lines at gap 0 must set its hit flag.
  // Judged as missing only, it would reach PHG 0 after two boundaries instead of 1.
  task gap_zero();
    int unsigned slice = 1;
    int unsigned a = 1, b = 2, c = 3, d = 4;
    int unsigned set = plain_set(40, '{a, b, c, d});
    touch(slice, set, 2, b, 1, "gap zero setup");
    repeat (2) touch(slice, set, 2, b, 0, "gap zero setup");
    touch(slice, set, 0, a, 1, "gap zero setup");
    repeat (2) touch(slice, set, 0, a, 0, "gap zero setup");
    env.regs.end_interval();
    touch(slice, set, 1, a, 1, "gap zero setup");
    repeat (2) touch(slice, set, 1, a, 0, "gap zero setup");
    env.regs.end_interval();
    expect_phg(slice, a, 1, "gap zero");
    expect_phg(slice, b, 1, "gap zero");
    touch(slice, set, 3, b, 1, "gap zero fill");
    for (int unsigned k = 10; k < 22; k++) touch(slice, set, k, c, 1, "gap zero fill");
    touch(slice, set, 1, a, 0, "gap zero fill");
    probe(slice, set, 40, d, a, 0, "gap zero probe");
  endtask

  // DR-13: a hit that raises sPHG meets an interval boundary. Whichever interval the hit
  // falls in, two boundaries later its partition has PHG sPHG + 1. Each slice sends its hit
  // at its own offset from the CMD write, so the boundary meets the hit at 16 offsets.
  task rollover();
    for (int unsigned round = 0; round < 2 && !stopped(); round++) begin
      int unsigned a = 1 + 4 * round, b = 2 + 4 * round, c = 3 + 4 * round, d = 4 + 4 * round;
      int unsigned set[NUM_SLICES];
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      set[slice] = plain_set(60 + 60 * round + 3 * slice, '{a, b, c, d});

      // Partition a ages its line L to HG 9 with hits at gap 0 on line M
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int unsigned s = slice;
        fork
          begin
            touch(s, set[s], 0, a, 1, "rollover setup");
            touch(s, set[s], 1, a, 1, "rollover setup");
            repeat (8) touch(s, set[s], 1, a, 0, "rollover setup");
          end
        join_none
      end
      wait fork;
      env.regs.end_interval();
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      expect_phg(slice, a, 1, "rollover setup");

      // The hit on L at HG 9 against the CMD write
      fork
        begin
          env.wait_cycles(12);
          env.regs.end_interval();
        end
      join_none
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int unsigned s = slice;
        fork
          begin
            env.wait_cycles(s + 8 * round);
            touch(s, set[s], 0, a, 0, "rollover hit");
          end
        join_none
      end
      wait fork;
      env.regs.end_interval();
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      expect_phg(slice, a, 10, "rollover");

      // A line of b with life 2 against lines of a with HG 4 and 5
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int unsigned s = slice;
        fork
          begin
            touch(s, set[s], 3, b, 1, "rollover fill");
            touch(s, set[s], 4, b, 1, "rollover fill");
            repeat (12) touch(s, set[s], 4, b, 0, "rollover fill");
            touch(s, set[s], 2, a, 1, "rollover fill");
            repeat (3) touch(s, set[s], 2, a, 0, "rollover fill");
            for (int unsigned k = 10; k < 21; k++) touch(s, set[s], k, c, 1, "rollover fill");
            probe(s, set[s], 40, d, a, 1, $sformatf(
                  "rollover probe, hit offset %0d", int'(s + 8 * round) - 12));
          end
        join_none
      end
      wait fork;
    end
  endtask

  // DR-16: a reuse partition pauses for two boundaries while a streamer drives the misses.
  // Its PHG must stay where its hits put it, not fall to the thrashing values 0 and 1.
  task pause_reuse();
    int unsigned slice = 2;
    int unsigned a = 1, b = 2, c = 3, d = 4;
    int unsigned set = plain_set(80, '{a, b, c, d});
    int unsigned stream_set = 200;
    int unsigned streamed = 0;

    touch(slice, set, 0, a, 1, "pause setup");
    touch(slice, set, 1, a, 1, "pause setup");
    repeat (5) touch(slice, set, 1, a, 0, "pause setup");
    touch(slice, set, 0, a, 0, "pause setup");
    for (int unsigned k = 10; k < 23; k++) touch(slice, set, k, c, 1, "pause setup");
    touch(slice, set, 2, b, 1, "pause setup");

    // Streamed reads in other sets end the first interval and two more
`ifdef LGN_REPL_MODEL
    while (env.model.repl[slice].intervals < 4 && !stopped()) begin
      touch(slice, stream_set + streamed % 64, 100 + streamed, b, 0, "pause stream");
      streamed++;
    end
`endif
    expect_phg(slice, a, 7, "pause");
    probe(slice, set, 40, d, a, 0, "pause probe");
  endtask

  // Hit and miss counters of every slice against the replacement model
  task check_counters();
    logic [31:0] value;
`ifdef LGN_REPL_MODEL
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned part = 0; part < 9; part++) begin  // every partition the tests use
        env.regs.read_counter(slice, CNT_HIT, part, value);
        if (value != 32'(env.model.repl[slice].hit_count[part]))
          fail($sformatf(
               "slice %0d partition %0d hit counter %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].hit_count[part]
               ));
        env.regs.read_counter(slice, CNT_MISS, part, value);
        if (value != 32'(env.model.repl[slice].miss_count[part]))
          fail($sformatf(
               "slice %0d partition %0d miss counter %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].miss_count[part]
               ));
        env.regs.read_counter(slice, CNT_OCC, part, value);
        if (value != 32'(env.model.repl[slice].parts[part].occupancy))
          fail($sformatf(
               "slice %0d partition %0d occupancy %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].parts[part].occupancy
               ));
      end
    end
`endif
  endtask
endclass
