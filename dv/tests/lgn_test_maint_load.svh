// Maintenance commands, stashes and counter reads beside traffic on every port
class lgn_test_maint_load extends lgn_test_checked;
  typedef logic [ADDR_W-1:0] byte_addr_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // A racing read of the hit and then the miss counter of one slice and partition. The
  // lower bound is evaluated once traffic has ended, when every line that was written
  // back is known.
  typedef struct {
    int unsigned slice;
    int unsigned part;
    int unsigned answered[NUM_PORTS];  // lookups queue sizes when the hit read began
    longint counted;
    longint most;
  } counter_race_t;

  localparam int unsigned OWNED_PART = 7;  // preloaded lines, no traffic of its own
  localparam int unsigned STASH_QUOTA_PART = 4;
  localparam int unsigned STASH_QUOTA = 6;
  localparam int unsigned STASH_QUOTA_LOW = 2;  // set halfway, below the occupancy
  localparam int unsigned NO_ALLOC_PART = 5;  // STASH.EN set, quota zero
  localparam int unsigned ADDRESS_COMMANDS = 12;  // commands by address in a stream
  localparam int unsigned EXACT_REQUESTS = 24;  // per slice and exact round

  lgn_traffic_cfg cfg;
  bit traffic_done;
  int unsigned scope_weights[3] = '{6, 1, 1};  // address, partition, every line
  int unsigned command_parts[$] = '{0, 1, 2, 3};

  // COMMAND STATE
  int unsigned accepted;
  int unsigned refused;
  longint first_refused_info = -1;
  int unsigned second_accepted;
  int unsigned rule_checks;
  bit hold_commands;
  bit commands_parked;
  bit stream_ended;
  bit commands_stopped;
  bit command_running;
  data_t running_command;
  bit owned[line_addr_t];
  longint snapshot_cycle;
  lgn_line snapshot[line_addr_t];

  // COUNTER STATE
  bit counter_busy;
  counter_race_t races[$];
  data_t last_value[NUM_SLICES][NUM_PARTS][2];
  int unsigned occupancy_polls;
  int unsigned exact_races;

  function new(string name, string variant);
    super.new(name, variant);
    foreach (last_value[slice, part, kind]) last_value[slice][part][kind] = 0;
  endfunction

  function bit stopped();
    return lgn_report::failures != 0;
  endfunction

  virtual task run();
    cfg = new();
    cfg.conflict_sets = 4;
    cfg.conflict_tags = 24;
    cfg.parts = '{0, 1, 2, 3};
    cfg.read_percent = 45;
    cfg.write_percent = 30;
    case (variant)
      "maint_load_commands": set_budget(ADDRESS_COMMANDS, 2, 10_000);
      "maint_load_partition": set_budget(40, 2, 10_000);
      "maint_load_stash_quota": set_budget(ADDRESS_COMMANDS + 60, 2, 20_000);
      "maint_load_counters": set_budget(2 * EXACT_REQUESTS + 8, 1, 10_000);
      "maint_load_reset": set_budget(20, 4, 30_000);
      "maint_load_mix": set_budget(ADDRESS_COMMANDS, 1, 20_000);
      default: ;
    endcase
    env.wait_ready();
    env.regs.clear_all_records();
    env.regs.irq_clear(32'hF);
    env.regs.irq_enable(32'h8);
    case (variant)
      "maint_load_commands": commands_under_load();
      "maint_load_partition": partition_under_load();
      "maint_load_stash_quota": stash_quota_under_load();
      "maint_load_counters": exact_counters();
      "maint_load_reset": reset_under_load();
      "maint_load_mix": mix_under_load();
      default: fail($sformatf("unknown maintenance load test %s", variant));
    endcase
    check_slice_records();
    lgn_report::info($sformatf(
                     "%0d commands accepted, %0d writes refused, %0d second commands accepted, %0d scope checks",
                     accepted,
                     refused,
                     second_accepted,
                     rule_checks
                     ));
  endtask

  // TRAFFIC
  function void load_ports(int unsigned gap_percent);
    foreach (env.port[index]) begin
      env.port[index].request_gap_percent = gap_percent;
      env.port[index].response_ready_percent = 85;
    end
  endfunction

  // Bursts with no gap alternate with quiet stretches. The traffic runs until the
  // commands that it is meant to meet have finished.
  task traffic();
    cfg.requests_per_port = 32'hFFFF_FFFF;
    traffic_done = 0;
    fork
      begin
        env.random_traffic(cfg);
        traffic_done = 1'b1;
      end
      while (!traffic_done) begin
        load_ports(0);
        repeat (lgn_random::range(300, 800)) if (!traffic_done) env.wait_cycles(1);
        load_ports(92);
        repeat (lgn_random::range(800, 1600)) if (!traffic_done) env.wait_cycles(1);
      end
    join
    lgn_report::info($sformatf("traffic of %0d requests ended", env.traffic_sent.size()));
  endtask

  // Each port sends the request it has drawn and then stops
  function void stop_traffic();
    cfg.requests_per_port = 0;
  endfunction

  function line_addr_t recent_line();
    int unsigned count = env.traffic_sent.size();
    if (count == 0) return env.line_in(lgn_random::range(0, 7), cfg.conflict_set_base, 0);
    return env.traffic_sent[count-1-lgn_random::range(0, (count>64)?63 : count-1)].line();
  endfunction

  // REFUSED WRITES
  function void note_refused(addr_t addr, data_t data);
    if (refused == 0) first_refused_info = (longint'(data) << 12) | longint'(addr);
    refused++;
  endfunction

  task expect_refused(addr_t addr, data_t data, string what, int unsigned epoch);
    bit slverr;
    env.regs.write(addr, data, slverr);
    if (env.resets != epoch) return;
    if (!slverr) fail($sformatf("%s: write %h = %h completed without PSLVERR", what, addr, data));
    else note_refused(addr, data);
  endtask

  // Every refused write since the record was cleared is counted in the request record
  task check_refused_record();
    if (refused == 0) begin
      env.regs.check_record(0, 0, "request record with no refused write", -1, 0);
      return;
    end
    env.regs.check_record(0, 0, "request record after the refused writes", int'(ERR_REG_REFUSED),
                          (refused > 16'hFFFF) ? 16'hFFFF : refused, first_refused_info,
                          (refused > 1) ? 1 : 0, 0);
    expect_irq_status(32'h1, 32'h1, "request error interrupt status after the refused writes");
  endtask

  // No fault is planted and memory answers without errors, and a drain after a quota
  // drop cannot end over the quota, since the partition's occupancy never rises while it
  // is over, so every slice record stays empty
  task check_slice_records();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      env.regs.check_record(1, slice, $sformatf("slice %0d correctable record", slice), -1, 0);
      env.regs.check_record(2, slice, $sformatf("slice %0d uncorrectable record", slice), -1, 0);
    end
  endtask

  // SCOPE RULE
  // Memory must hold, in every byte of every line in scope, the line as the model had it
  // before the MAINT_CMD write began, or the data of a write that was still open then or
  // came later. A write answered before the APB write began was merged before the
  // command was accepted.
  function void take_snapshot(lgn_mt_scope_e scope, int unsigned part, line_addr_t line);
    snapshot.delete();
    snapshot_cycle = env.cycle;
    case (scope)
      MT_SCOPE_ADDR: snapshot[line] = env.model.line_of(line).copy();
      MT_SCOPE_PART: begin
        if (part == OWNED_PART) foreach (owned[key]) snapshot[key] = env.model.line_of(key).copy();
      end
      default: foreach (env.model.expected[key]) snapshot[key] = env.model.expected[key].copy();
    endcase
  endfunction

  function bit newer_write(line_addr_t line, int unsigned index, byte unsigned value);
    if (!env.model.write_log.exists(line)) return 1'b0;
    foreach (env.model.write_log[line][position]) begin
      lgn_tb_request write = env.model.write_log[line][position];
      if (write.dropped || !write.writes_byte(index) || write.data[index] != value) continue;
      if (!write.done || write.done_cycle >= snapshot_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void check_scope(string what);
    int unsigned mismatches = 0;
    foreach (snapshot[line]) begin
      lgn_line memory = env.image.get(line);
      for (int unsigned beat = 0; beat < 2; beat++) begin
        if (snapshot[line].beat_poisoned(beat) || memory.beat_poisoned(beat)) continue;
        for (int unsigned index = beat * 32; index < beat * 32 + 32; index++) begin
          if (memory.data[index] == snapshot[line].data[index]) continue;
          if (newer_write(line, index, memory.data[index])) continue;
          mismatches++;
          if (mismatches <= 4)
            fail($sformatf(
                 "%s: memory line %h byte %0d is %02h, the line held %02h when the command was written",
                 what,
                 line,
                 index,
                 memory.data[index],
                 snapshot[line].data[index]
                 ));
          break;
        end
      end
    end
    rule_checks += snapshot.num();
    snapshot.delete();
  endfunction

  // COMMANDS
  task park();
    while (hold_commands) begin
      commands_parked = 1'b1;
      env.wait_cycles(1);
    end
    commands_parked = 0;
  endtask

  function lgn_mt_scope_e pick_scope();
    int unsigned total = scope_weights[0] + scope_weights[1] + scope_weights[2];
    int unsigned choice = lgn_random::range(0, total - 1);
    if (choice < scope_weights[0]) return MT_SCOPE_ADDR;
    if (choice < scope_weights[0] + scope_weights[1]) return MT_SCOPE_PART;
    return MT_SCOPE_ALL;
  endfunction

  // Poll MAINT_STATUS until DONE. Once a command has been accepted, BUSY and DONE are
  // never both set nor both clear. Returns 0 when a reset ended the command.
  task wait_done_status(string what, int unsigned epoch, bit parkable, output bit finished);
    data_t status;
    bit slverr;
    longint start = env.cycle;
    longint limit = env.regs.maint_limit();
    finished = 0;
    forever begin
      if (parkable) park();
      if (env.resets != epoch) return;
      env.regs.read(REG_MAINT_STATUS, status, slverr);
      lgn_report::maint_polls++;
      if (env.resets != epoch) return;
      if (slverr) fail($sformatf("%s: MAINT_STATUS read with PSLVERR", what));
      if (status[1:0] == 2'b11 || status[1:0] == 2'b00) begin
        fail($sformatf("%s: MAINT_STATUS %h with a command accepted", what, status));
        return;
      end
      if (status[1]) break;
      if (env.cycle - start > limit) begin
        lgn_report::fail_and_finish($sformatf("%s: not done within %0d cycles", what, limit));
        return;
      end
    end
    finished = 1'b1;
  endtask

  // Write one command, with random reserved bits, and sometimes a second one at once and
  // an illegal one, then wait for it and check memory against its scope. Only the command
  // stream parks while a reset is prepared.
  task run_command(lgn_mt_op_e op, lgn_mt_scope_e scope, int unsigned part, line_addr_t line,
                   bit check_memory = 1'b1, bit second = 1'b1, bit parkable = 1'b0);
    data_t command = env.regs.maint_command(op, scope, part);
    data_t noise = lgn_random::value32() & ~32'h0000_0F33;
    data_t value;
    bit slverr;
    bit finished;
    longint accept_cycle;
    string what = $sformatf("command %h", command);
    int unsigned epoch = env.resets;

    if (scope == MT_SCOPE_ADDR) begin
      byte_addr_t addr = lgn_env::addr_of(line, lgn_random::range(0, 63));
      env.regs.write_checked(REG_MAINT_ADDR_LO, addr[31:0]);
      env.regs.write_checked(REG_MAINT_ADDR_HI, data_t'(addr[51:32]) | (noise & 32'hFFF0_0000));
      env.regs.read_checked(REG_MAINT_ADDR_HI, value);
      if (env.resets != epoch) return;
      if (value != data_t'(addr[51:32]))
        fail($sformatf("%s: MAINT_ADDR_HI reads %h, expected %h", what, value, addr[51:32]));
    end
    if (check_memory) take_snapshot(scope, part, line);
    else snapshot.delete();
    env.regs.write(REG_MAINT_CMD, command | noise, slverr);
    if (env.resets != epoch) return;
    if (slverr) begin
      fail($sformatf("%s: refused with no command running", what));
      return;
    end
    accept_cycle = env.cycle;
    accepted++;
    env.regs.changes++;
    command_running = 1'b1;
    running_command = command;
    env.regs.read_checked(REG_MAINT_CMD, value);
    if (env.resets != epoch) return;
    if (value != command) fail($sformatf("%s: MAINT_CMD reads %h", what, value));

    // A second command while the first runs. It keeps the scope, so one that is accepted
    // after a short command by address does not start a walk. A walk makes one lookup per
    // way, so a second command accepted sooner than that after the first is a fault.
    if (second && lgn_random::percent(50)) begin
      data_t other = env.regs.maint_command(
          lgn_random::percent(50) ? MT_OP_CLEAN : MT_OP_INVAL, scope, lgn_random::range(0, 15)
      );
      env.regs.write(REG_MAINT_CMD, other, slverr);
      if (env.resets != epoch) return;
      if (slverr) begin
        note_refused(REG_MAINT_CMD, other);
      end else if (scope != MT_SCOPE_ADDR &&
                   env.cycle - accept_cycle < longint'(env.sets) * NUM_WAYS) begin
        fail($sformatf("%s: second command %h accepted %0d cycles into the walk", what, other,
                       env.cycle - accept_cycle));
        return;
      end else begin
        // The first command had finished, so its scope is checked now and the second
        // one, accepted after the snapshot, is only waited for
        second_accepted++;
        check_scope($sformatf("%s, finished before a second command", what));
        command = other;
        running_command = other;
        what = $sformatf("second command %h", other);
      end
      env.regs.read_checked(REG_MAINT_CMD, value);
      if (env.resets != epoch) return;
      if (value != command)
        fail($sformatf("%s: MAINT_CMD reads %h after a second write", what, value));
    end

    // Illegal commands are refused whether or not one runs
    if (lgn_random::percent(25)) begin
      int unsigned kind = lgn_random::range(0, 2);
      data_t illegal = data_t'(op) | (data_t'(3) << 4);
      if (kind == 0) illegal = env.regs.maint_command(MT_OP_NONE, MT_SCOPE_ALL, 0);
      else if (kind == 1) illegal = data_t'(3) | (data_t'(lgn_random::range(0, 2)) << 4);
      expect_refused(REG_MAINT_CMD, illegal, "illegal MAINT_CMD", epoch);
      if (env.resets != epoch) return;
    end
    if (lgn_random::percent(25)) begin
      expect_refused(REG_CNT_SEL, (data_t'(3) << 16) | data_t'(lgn_random::range(0, 7)),
                     "CNT_SEL with KIND 3", epoch);
      if (env.resets != epoch) return;
    end

    wait_done_status(what, epoch, parkable, finished);
    command_running = 0;
    if (!finished) return;
    check_scope(what);
    expect_irq_status(32'h8, 32'h8, $sformatf("%s: interrupt status when done", what));
    expect_irq_maint_line(1'b1, $sformatf("%s: maintenance interrupt when done", what));
    env.regs.irq_clear(32'h8);
    expect_irq_maint_line(1'b0, $sformatf("%s: maintenance interrupt after the clear", what));
  endtask

  task random_command();
    lgn_mt_scope_e scope = pick_scope();
    lgn_mt_op_e op = lgn_random::percent(50) ? MT_OP_CLEAN : MT_OP_INVAL;
    int unsigned part = command_parts[lgn_random::range(0, command_parts.size()-1)];
    run_command(op, scope, part, recent_line(), 1'b1, 1'b1, 1'b1);
  endtask

  task command_stream(int unsigned count);
    for (int unsigned index = 0; index < count && !traffic_done && !stopped(); index++) begin
      park();
      if (commands_stopped) break;
      random_command();
      env.wait_cycles(lgn_random::range(0, 30));
    end
    stream_ended = 1'b1;
  endtask

  // COUNTERS
  // A counter read is a CNT_SEL write and a CNT_DATA read, and two threads read counters
  // at once in some tests, so each read holds the pair. Refused CNT_SEL writes may still
  // fall between the two, on purpose.
  task read_counter(int unsigned slice, lgn_cnt_kind_e kind, int unsigned part,
                    output data_t value);
    while (counter_busy) env.wait_cycles(1);
    counter_busy = 1'b1;
    env.regs.read_counter(slice, kind, part, value);
    counter_busy = 0;
  endtask

  function int unsigned answered_lookups(int unsigned slice, int unsigned part,
                                         const ref int unsigned sizes[NUM_PORTS]);
    int unsigned count = 0;
    foreach (env.port[index]) begin
      for (int unsigned position = 0; position < sizes[index]; position++) begin
        lgn_requester::lookup_t entry = env.port[index].lookups[position];
        if (slice_of_line(entry.line) != slice || entry.part != part) continue;
        if (entry.read && env.written_back.exists(entry.line)) continue;
        count++;
      end
    end
    return count;
  endfunction

  function int unsigned accepted_in_flight(int unsigned slice, int unsigned part);
    int unsigned count = 0;
    foreach (env.port[index]) begin
      foreach (env.port[index].outstanding[rid]) begin
        lgn_tb_request request = env.port[index].outstanding[rid];
        if (request.slice() == slice && request.part == part && request.accept_cycle >= 0 &&
            !request.expect_error)
          count++;
      end
    end
    return count;
  endfunction

  function int unsigned possible_lookups(int unsigned slice, int unsigned part);
    int unsigned count = accepted_in_flight(slice, part);
    foreach (env.port[index]) begin
      foreach (env.port[index].lookups[position]) begin
        lgn_requester::lookup_t entry = env.port[index].lookups[position];
        if (slice_of_line(entry.line) == slice && entry.part == part) count++;
      end
    end
    return count;
  endfunction

  // Hit and miss counters never fall, and their sum lies between the lookups answered
  // before the first read and those accepted by the end of the second
  task counter_race_once(int unsigned slice, int unsigned part);
    counter_race_t race;
    data_t value[2];
    longint race_start = env.cycle;
    race.slice = slice;
    race.part  = part;
    foreach (env.port[index]) race.answered[index] = env.port[index].lookups.size();
    for (int unsigned kind = 0; kind < 2; kind++) begin
      read_counter(slice, lgn_cnt_kind_e'(kind), part, value[kind]);
      if (value[kind] < last_value[slice][part][kind])
        fail($sformatf(
             "slice %0d partition %0d %s counter read %0d after %0d",
             slice,
             part,
             lgn_cnt_kind_e'(kind),
             value[kind],
             last_value[slice][part][kind]
             ));
      last_value[slice][part][kind] = value[kind];
    end
    race.counted = longint'(value[0]) + value[1];
    race.most = possible_lookups(slice, part);
    if (race.counted > race.most)
      fail($sformatf(
           "slice %0d partition %0d: %0d hits and %0d misses read in cycles %0d to %0d, with at most %0d lookups made (%0d accepted requests in flight)",
           slice,
           part,
           value[0],
           value[1],
           race_start,
           env.cycle,
           race.most,
           accepted_in_flight(slice, part)
           ));
    races.push_back(race);
  endtask

  function void check_races();
    int unsigned low_hits = 0;
    foreach (races[index]) begin
      int unsigned least = answered_lookups(
          races[index].slice, races[index].part, races[index].answered
      );
      if (races[index].counted < least)
        fail($sformatf(
             "slice %0d partition %0d: %0d hits and misses read racing traffic, %0d lookups answered before",
             races[index].slice,
             races[index].part,
             races[index].counted,
             least
             ));
      if (races[index].counted == least) low_hits++;
    end
    lgn_report::info(
        $sformatf(
        "%0d racing counter reads checked, %0d at their lower bound", races.size(), low_hits));
  endfunction

  task counter_stream();
    while (!traffic_done && !stopped()) begin
      counter_race_once(lgn_random::range(0, NUM_SLICES - 1), cfg.parts[lgn_random::range(
                        0, cfg.parts.size()-1)]);
      env.wait_cycles(lgn_random::range(0, 20));
    end
  endtask

  // BACK-TO-BACK COMMANDS
  // Commands by address one after another beside reads, writes and stashes from every
  // port and racing counter reads, then an invalidate of every line beside the same
  // traffic. The traffic stops when the invalidate is done.
  task commands_under_load();
    cfg.max_outstanding = 12;
    scope_weights = '{1, 0, 0};
    env.regs.set_stash_enable(1, 1'b1);
    env.regs.set_stash_enable(3, 1'b1);
    env.regs.end_interval();
    fork
      traffic();
      counter_stream();
      begin
        while (env.traffic_sent.size() < 8 * 40 && !stopped()) env.wait_cycles(10);
        command_stream(ADDRESS_COMMANDS);
        run_command(MT_OP_INVAL, MT_SCOPE_ALL, 0, '0);
        stop_traffic();
      end
    join
    check_races();
    env.drain();
    check_refused_record();
    read_back_all();
  endtask

  // PARTITION SCOPE
  // Partition 7 owns preloaded lines in ways 0 to 5 of the sets of the traffic and makes
  // no request after that. Commands by address on its lines and then an invalidate by
  // partition 7 run beside traffic of partitions 0 to 3, which hits and writes those
  // lines. The traffic may allocate ways 8 to 15 only, so it never evicts them and every
  // one stays in scope until it is invalidated. When the invalidate is done no line of
  // partition 7 is left, and every dirty one is in memory.
  task preload_owned();
    lgn_tb_request requests  [$];
    int unsigned   count = 0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned set = 0; set < cfg.conflict_sets; set++) begin
        for (int unsigned k = 0; k < 6; k++) begin
          line_addr_t line = env.line_in(slice, cfg.conflict_set_base + set, 2 * k);
          lgn_tb_request request = (k % 3 == 2) ? lgn_tb_request::make_read(
              lgn_env::addr_of(line), 63, OWNED_PART
          ) : lgn_tb_request::make_write(
              lgn_env::addr_of(line), 63, OWNED_PART
          );
          env.port[count%NUM_PORTS].send(request);
          requests.push_back(request);
          owned[line] = 1'b1;
          count++;
        end
      end
    end
    foreach (requests[index])
      expect_response(requests[index], requests[index].is_write() ? RSP_ACK : RSP_DATA,
                      "preload of partition 7");
    env.drain();
  endtask

  task expect_owned_occupancy(int unsigned most, bit exact, string what);
    data_t value;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, OWNED_PART, value);
      if (exact ? value != most : value > most)
        fail($sformatf(
             "%s: slice %0d partition %0d occupancy %0d, expected %s%0d",
             what,
             slice,
             OWNED_PART,
             value,
             exact ? "" : "at most ",
             most
             ));
    end
  endtask

  // Each invalidate by address took one line of partition 7 from its slice
  task expect_owned_lines(string what);
    int unsigned lines[NUM_SLICES] = '{default: 0};
    data_t value;
    foreach (owned[key]) lines[slice_of_line(key)]++;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, OWNED_PART, value);
      if (value != lines[slice])
        fail($sformatf(
             "%s: slice %0d partition %0d occupancy %0d, expected %0d",
             what,
             slice,
             OWNED_PART,
             value,
             lines[slice]
             ));
    end
  endtask

  task partition_under_load();
    int unsigned per_slice = cfg.conflict_sets * 6;
    cfg.max_outstanding = 12;
    preload_owned();
    expect_owned_occupancy(per_slice, 1'b1, "after the preload");
    foreach (cfg.parts[index]) set_mask(cfg.parts[index], 16'hFF00);
    env.regs.set_stash_enable(0, 1'b1);
    env.regs.end_interval();
    fork
      traffic();
      counter_stream();
      begin
        while (env.traffic_sent.size() < 8 * 40 && !stopped()) env.wait_cycles(10);

        // An owned line invalidated by address can come back for another partition
        for (int unsigned count = 0; count < 6; count++) begin
          line_addr_t lines[$];
          line_addr_t line;
          lgn_mt_op_e op = (count % 2 == 0) ? MT_OP_CLEAN : MT_OP_INVAL;
          foreach (owned[key]) lines.push_back(key);
          line = lines[lgn_random::range(0, lines.size()-1)];
          run_command(op, MT_SCOPE_ADDR, 0, line, 1'b1, 1'b0);
          if (op == MT_OP_INVAL) owned.delete(line);
        end
        expect_owned_lines("after the commands by address");
        run_command(MT_OP_INVAL, MT_SCOPE_PART, OWNED_PART, '0);
        expect_owned_occupancy(0, 1'b1, "after the invalidate by partition");
        stop_traffic();
      end
    join
    check_races();
    env.drain();
    check_refused_record();
    read_back_all();
  endtask

  // STASHING AT AND PAST QUOTA
  // Partition 4 stashes with STASH.EN set at a quota of 6 lines per slice, partition 5
  // with STASH.EN set at quota 0, beside consumers that read the stashed lines and
  // commands by address. Partition 5 can never allocate, so each of its stashes is
  // written to memory, which holds the data when the ACK comes. Halfway the quota of
  // partition 4 drops to 2, below its occupancy, and its drain runs beside its stashes.
  task no_alloc_stashes(int unsigned count);
    for (int unsigned index = 0; index < count && !stopped(); index++) begin
      int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
      line_addr_t line = env.line_in(
          slice,
          cfg.conflict_set_base + lgn_random::range(
              0, cfg.conflict_sets - 1
          ),
          100 + lgn_random::range(
              0, 7)
      );
      int unsigned offset = lgn_random::range(0, 63);
      int unsigned writes = env.mem[slice].writes_of(line);
      lgn_tb_request request = lgn_tb_request::make_stash(
          lgn_env::addr_of(line, offset), lgn_random::range(0, 63 - offset), NO_ALLOC_PART
      );
      lgn_line memory;
      env.port[index%NUM_PORTS].execute(request);
      if (request.dropped || request.rtype != RSP_ACK) begin
        fail($sformatf("%s: %s, expected ACK", request.describe(), request.rtype.name()));
        continue;
      end
      memory = env.image.get(line);
      for (int unsigned byte_index = 0; byte_index < 64; byte_index++) begin
        if (request.writes_byte(
                byte_index
            ) && memory.data[byte_index] != request.data[byte_index]) begin
          fail($sformatf(
               "%s: memory byte %0d is %02h at the ACK, the stash wrote %02h",
               request.describe(),
               byte_index,
               memory.data[byte_index],
               request.data[byte_index]
               ));
          break;
        end
      end
      if (env.mem[slice].writes_of(line) != writes + 1)
        fail($sformatf(
             "%s: %0d memory writes, expected 1",
             request.describe(),
             env.mem[slice].writes_of(
                 line
             ) - writes
             ));
      if (env.mem[slice].reads_of(line) != 0)
        fail($sformatf("%s: stash without allocation read its line", request.describe()));
    end
  endtask

  // Once every request accepted before the quota drop has been answered, a slice whose
  // occupancy has been read at or below the new quota never goes above it again
  bit quota_dropped;
  bit low_seen[NUM_SLICES];

  function int unsigned stash_quota_now(int unsigned slice);
    return (quota_dropped && low_seen[slice]) ? STASH_QUOTA_LOW : STASH_QUOTA;
  endfunction

  task poll_stash_occupancy();
    data_t value;
    while (!traffic_done && !stopped()) begin
      int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
      int unsigned most = stash_quota_now(slice);
      read_counter(slice, CNT_OCC, STASH_QUOTA_PART, value);
      if (value > most)
        fail($sformatf(
             "slice %0d: partition %0d occupancy %0d over %0d", slice, STASH_QUOTA_PART, value, most
             ));
      if (quota_dropped && value <= STASH_QUOTA_LOW) low_seen[slice] = 1'b1;
      read_counter(slice, CNT_OCC, NO_ALLOC_PART, value);
      if (value != 0)
        fail($sformatf(
             "slice %0d: partition %0d occupancy %0d at quota 0", slice, NO_ALLOC_PART, value));
      occupancy_polls++;
      env.wait_cycles(lgn_random::range(0, 30));
    end
  endtask

  task drop_stash_quota();
    lgn_tb_request earlier[$];
    longint start;
    set_quota(STASH_QUOTA_PART, STASH_QUOTA_LOW);
    env.regs.end_interval();
    foreach (env.port[index]) begin
      foreach (env.port[index].outstanding[rid]) earlier.push_back(env.port[index].outstanding[rid]);
      if (env.port[index].current != null) earlier.push_back(env.port[index].current);
    end
    foreach (earlier[index]) wait_done(earlier[index]);
    quota_dropped = 1'b1;

    // A drain that is due while a command runs waits for it, and one pass over the
    // sets brings the occupancy down to the quota
    start = env.cycle;
    while (!stopped()) begin
      int unsigned drained = 0;
      foreach (low_seen[slice]) drained += low_seen[slice];
      if (drained == NUM_SLICES) break;
      if (env.cycle - start > 2 * env.regs.maint_limit()) begin
        fail($sformatf("partition %0d over quota %0d in %0d slices %0d cycles after the drop",
                       STASH_QUOTA_PART, STASH_QUOTA_LOW, NUM_SLICES - drained,
                       env.cycle - start));
        break;
      end
      env.wait_cycles(50);
    end
    lgn_report::info($sformatf("partition %0d drained to its quota in every slice within %0d cycles",
                               STASH_QUOTA_PART, env.cycle - start));
  endtask

  task stash_quota_under_load();
    cfg.parts = '{0, 1, STASH_QUOTA_PART, STASH_QUOTA_PART, 6};
    cfg.read_percent = 40;
    cfg.write_percent = 15;
    cfg.max_outstanding = 12;
    scope_weights = '{1, 0, 0};
    env.regs.set_stash_enable(STASH_QUOTA_PART, 1'b1);
    env.regs.set_stash_enable(NO_ALLOC_PART, 1'b1);
    set_quota(STASH_QUOTA_PART, STASH_QUOTA);
    set_quota(NO_ALLOC_PART, 0);
    env.regs.end_interval();
    fork
      traffic();
      poll_stash_occupancy();
      no_alloc_stashes(60);
      begin
        while (env.traffic_sent.size() < 8 * 40 && !stopped()) env.wait_cycles(10);
        command_stream(ADDRESS_COMMANDS / 2);
        drop_stash_quota();
        command_stream(ADDRESS_COMMANDS / 2);
        stop_traffic();
      end
    join
    lgn_report::info($sformatf("%0d occupancy polls", occupancy_polls));
    env.drain();
    check_refused_record();
    check_counters_settled();
    read_back_all();
  endtask

  // EXACT COUNTERS
  // One request per slice in flight in all eight slices, so the replacement model
  // predicts every hit and miss. Counter reads race the traffic, and between the rounds
  // commands by address run with nothing else in flight, so the model can follow them.
  // Each must write back exactly the dirty lines in scope.
  localparam int unsigned EXACT_FIRST_SET = 40;
  int unsigned exact_parts[$] = '{4, 5, 6, 7, 8};
  bit exact_streaming;

  task exact_stream(lgn_test_exact helper, int unsigned slice, int unsigned requests);
    for (int unsigned count = 0; count < requests && !stopped(); count++) begin
      int unsigned part = exact_parts[lgn_random::range(0, exact_parts.size()-1)];
      int unsigned set = EXACT_FIRST_SET + lgn_random::range(0, 2);
      int unsigned tag = (part == 7) ? 1000 + slice * 400 + count : part * 40 + lgn_random::range(
          0, (part == 6) ? 30 : 9
      );
      line_addr_t line = env.line_in(slice, set, tag);
      int unsigned kind = lgn_random::range(0, 99);
      int unsigned offset = lgn_random::range(0, 40);
      lgn_tb_request request;
      if (kind < 45) request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset), 20, part);
      else if (kind < 60) request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
      else if (kind < 75)
        request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 20, part);
      else
        request = lgn_tb_request::make_stash(
            lgn_env::addr_of(line, (kind < 88) ? 0 : offset), (kind < 88) ? 63 : 20, part
        );
      helper.issue(request, $sformatf("slice %0d request %0d", slice, count));
    end
  endtask

  function bit slice_in_flight(int unsigned slice, int unsigned part);
    foreach (env.port[index]) begin
      foreach (env.port[index].outstanding[rid]) begin
        lgn_tb_request request = env.port[index].outstanding[rid];
        if (request.slice() == slice && request.part == part) return 1'b1;
      end
      if (env.port[index].current != null && env.port[index].current.slice() == slice &&
          env.port[index].current.part == part)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A racing read lies between the model's count before it and after it, plus one for
  // a request of that slice and partition still in flight
  task exact_counter_stream();
`ifdef LGN_REPL_MODEL
    while (exact_streaming && !stopped()) begin
      int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
      int unsigned part = exact_parts[lgn_random::range(0, exact_parts.size()-1)];
      lgn_cnt_kind_e kind = lgn_random::percent(50) ? CNT_HIT : CNT_MISS;
      longint least = (kind == CNT_HIT) ? env.model.repl[slice].hit_count[part] :
          env.model.repl[slice].miss_count[part];
      longint most;
      data_t value;
      read_counter(slice, kind, part, value);
      most = (kind == CNT_HIT) ? env.model.repl[slice].hit_count[part] :
          env.model.repl[slice].miss_count[part];
      if (slice_in_flight(slice, part)) most++;
      if (value < least || value > most)
        fail($sformatf(
             "slice %0d partition %0d %s counter %0d racing traffic, model %0d to %0d",
             slice,
             part,
             kind.name(),
             value,
             least,
             most
             ));
      exact_races++;
      env.wait_cycles(lgn_random::range(0, 10));
    end
`endif
  endtask

  task exact_round(lgn_test_exact helper, int unsigned requests);
    exact_streaming = 1'b1;
    fork
      begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          automatic int unsigned stream_slice = slice;
          fork
            exact_stream(helper, stream_slice, requests);
          join_none
        end
        wait fork;
        exact_streaming = 0;
      end
      exact_counter_stream();
    join
    env.drain();
  endtask

  // Run one command with nothing in flight and apply it to the model: every way in scope
  // is cleaned or invalidated, and exactly its dirty lines are written back once
  task exact_command(lgn_mt_op_e op, lgn_mt_scope_e scope, int unsigned part, line_addr_t line,
                     string what);
`ifdef LGN_REPL_MODEL
    int unsigned writes_before[line_addr_t];
    int unsigned wanted = 0;
    int unsigned total_before = memory_writes();
    line_addr_t scoped[$];
    bit dirty[$];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
      for (int unsigned index = 0; index < env.sets * NUM_WAYS; index++) begin
        bit in_scope;
        if (!repl.ways[index].valid) continue;
        case (scope)
          MT_SCOPE_ADDR: in_scope = repl.lines[index] == line;
          MT_SCOPE_PART: in_scope = repl.ways[index].part == part;
          default: in_scope = 1'b1;
        endcase
        if (!in_scope) continue;
        scoped.push_back(repl.lines[index]);
        dirty.push_back(repl.dirty[index]);
        writes_before[repl.lines[index]] = env.mem[slice].writes_of(repl.lines[index]);
        if (repl.dirty[index]) wanted++;
        if (op == MT_OP_INVAL) repl.invalidate(index / NUM_WAYS, index % NUM_WAYS);
        else repl.clean(index / NUM_WAYS, index % NUM_WAYS);
      end
    end
    env.model.exact = 0;
    run_command(op, scope, part, line, 1'b0, 1'b0);
    env.drain();
    env.model.exact = 1;
    foreach (scoped[index]) begin
      expect_writes(scoped[index], writes_before[scoped[index]] + dirty[index], what);
      memory_matches(scoped[index], what);
    end
    if (memory_writes() - total_before != wanted)
      fail($sformatf(
           "%s: %0d memory writes, the model has %0d dirty lines in scope",
           what,
           memory_writes() - total_before,
           wanted
           ));
    lgn_report::info($sformatf("%s: %0d lines in scope, %0d dirty", what, scoped.size(), wanted));
`endif
  endtask

  function line_addr_t resident_line(int unsigned slice);
`ifdef LGN_REPL_MODEL
    lgn_repl_model_pkg::lgn_repl_model repl = env.model.repl[slice];
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      int unsigned index = (EXACT_FIRST_SET + lgn_random::range(
          0, 2
      )) * NUM_WAYS + lgn_random::range(
          0, NUM_WAYS - 1
      );
      if (repl.ways[index].valid) return repl.lines[index];
    end
`endif
    return env.line_in(slice, EXACT_FIRST_SET, 0);
  endfunction

  task exact_counters();
    lgn_test_exact helper = new(name, "access");
    bit slverr;
    data_t value;
    helper.env = env;
    env.regs.set_control(1'b0, 5, slverr);
    if (slverr) fail("CTRL write refused");
    env.regs.set_stash_enable(5, 1'b1);
    env.regs.set_stash_enable(6, 1'b1);
    set_quota(6, 5);
    set_mask(8, 16'h0F0F);
    env.regs.end_interval();
    env.model.exact = 1;

    exact_round(helper, EXACT_REQUESTS);

    // A refused CNT_SEL keeps the selection
    env.regs.write_checked(REG_CNT_SEL, data_t'(2) | (data_t'(5) << 8));
    expect_refused(REG_CNT_SEL, (data_t'(3) << 16) | data_t'(6), "CNT_SEL with KIND 3", env.resets);
    env.regs.read_checked(REG_CNT_SEL, value);
    if (value != (data_t'(2) | (data_t'(5) << 8)))
      fail($sformatf("CNT_SEL reads %h after a refused write", value));

    for (int unsigned slice = 0; slice < NUM_SLICES; slice += 3)
      exact_command(MT_OP_INVAL, MT_SCOPE_ADDR, 0, resident_line(slice), $sformatf(
                    "invalidate by address in slice %0d", slice));
    exact_command(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, resident_line(1), "clean by address in slice 1");
    helper.check_counters();

    // The model keeps HG and recency through the commands, so the second round also
    // shows that they changed neither
    exact_round(helper, EXACT_REQUESTS);
    helper.check_counters();
    lgn_report::info($sformatf("%0d racing counter reads checked", exact_races));
    check_refused_record();
    env.model.exact = 0;
  endtask

  // SET AND MASK SHORTHANDS
  task set_quota(int unsigned part, data_t lines);
    bit slverr;
    env.regs.set_quota(part, lines, slverr);
    if (slverr) fail($sformatf("quota %0d of partition %0d refused", lines, part));
  endtask

  task set_mask(int unsigned part, logic [15:0] mask);
    bit slverr;
    env.regs.set_way_mask(part, mask, slverr);
    if (slverr) fail($sformatf("way mask %h of partition %0d refused", mask, part));
  endtask

  // RESET UNDER COMMANDS
  // Resets land while a command runs beside traffic. Afterwards the maintenance registers
  // and interrupts read zero, and a command written while the sweep runs is held and
  // completes.
  task expect_cleared_registers(string what);
    data_t value;
    env.regs.read_checked(REG_MAINT_STATUS, value);
    if (value != 0) fail($sformatf("%s: MAINT_STATUS %h", what, value));
    env.regs.read_checked(REG_STATUS, value);
    if (value[8]) fail($sformatf("%s: STATUS.MAINT_BUSY set", what));
    env.regs.read_checked(REG_MAINT_CMD, value);
    if (value != 0) fail($sformatf("%s: MAINT_CMD %h", what, value));
    env.regs.read_checked(REG_IRQ_STATUS, value);
    if (value != 0) fail($sformatf("%s: IRQ_STATUS %h", what, value));
    if (env.apb_vif.irq_maint !== 1'b0) fail($sformatf("%s: maintenance interrupt high", what));
  endtask

  task reset_rounds(int unsigned rounds);
    for (int unsigned round = 0; round < rounds && !stopped(); round++) begin
      longint start = env.cycle;
      while (!command_running && env.cycle - start < 20_000) env.wait_cycles(1);
      env.wait_cycles(lgn_random::range(0, 400));
      hold_commands = 1'b1;
      while (!commands_parked && !stream_ended) env.wait_cycles(1);
      if (!command_running) lgn_report::info("the command finished before the reset");
      else lgn_report::info($sformatf("reset %0d under command %h", round, running_command));
      env.reset_dut(lgn_random::range(2, 40));
      command_running = 0;
      refused = 0;
      expect_cleared_registers($sformatf("after reset %0d", round));
      env.regs.irq_enable(32'h8);
      if (env.port[0].vif.req_ready)
        lgn_report::info($sformatf(
                         "reset %0d: the sweep ended before the command was written", round));
      run_command(lgn_random::percent(50) ? MT_OP_CLEAN : MT_OP_INVAL, MT_SCOPE_ADDR, 0,
                  recent_line());
      if (round == rounds - 1) commands_stopped = 1'b1;
      hold_commands = 0;
    end
  endtask

  task reset_under_load();
    cfg.max_outstanding = 10;
    scope_weights = '{2, 1, 2};
    env.regs.set_stash_enable(2, 1'b1);
    env.regs.end_interval();
    fork
      traffic();
      command_stream(1000);
      begin
        reset_rounds(3);
        while (!stream_ended) env.wait_cycles(1);
        stop_traffic();
      end
    join
    env.drain();
    check_counters_settled();
    read_back_all();
  endtask

  // MIXED FEATURES
  // Stashes with and without allocation, a way mask, a quota and a stash enable changed
  // under traffic, the patrol scrubber, commands by address back to back, racing counter
  // reads and backpressure on AXI writes and reads. The bench looks for hangs and lost
  // data. STASH.EN is only ever set here, because the settled occupancy bound counts the
  // stashes of a partition only while its STASH.EN is set.
  task mix_under_load();
    foreach (env.mem[slice]) begin
      env.mem[slice].aw_ready_percent = 70;
      env.mem[slice].r_valid_percent  = 80;
    end
    cfg.parts = '{0, 1, 2, 3, 4, 5};
    cfg.read_percent = 45;
    cfg.write_percent = 30;
    cfg.conflict_sets = 8;
    cfg.conflict_set_base = 3;
    cfg.max_outstanding = 12;
    scope_weights = '{1, 0, 0};
    command_parts = '{0, 1, 2, 3, 4, 5};
    env.regs.set_stash_enable(2, 1'b1);
    env.regs.set_stash_enable(4, 1'b1);
    set_quota(3, 40);
    set_mask(5, 16'h00FF);
    env.regs.end_interval();
    env.regs.set_scrub(200);
    fork
      traffic();
      counter_stream();
      begin
        while (env.traffic_sent.size() < 8 * 40 && !stopped()) env.wait_cycles(10);
        command_stream(ADDRESS_COMMANDS / 2);
        set_quota(4, 12);
        set_mask(5, 16'hFF00);
        env.regs.set_stash_enable(3, 1'b1);
        env.regs.end_interval();
        command_stream(ADDRESS_COMMANDS / 2);
        stop_traffic();
      end
    join
    env.regs.set_scrub(0);
    check_races();
    env.drain();
    check_refused_record();
    check_counters_settled();
    read_back_all();
  endtask

  // Counter checks of the full flush, which these tests end with in place of the flush
  // itself, since a walk over every way takes two cycles a way
  task check_counters_settled();
    lgn_env::counter_table_t hits;
    lgn_env::counter_table_t misses;
    lgn_env::counter_table_t occupancy;
    env.read_counters(0, hits);
    env.read_counters(1, misses);
    env.read_counters(2, occupancy);
    env.check_settled_occupancy(occupancy);
    env.check_lookup_counters(hits, misses);
  endtask
endclass
