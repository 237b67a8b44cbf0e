// Requests that meet at the edges of the hazard windows of the tag pipeline
class lgn_test_race extends lgn_test;
  string variant;

  // Rounds seen at each offset between a race's two handshakes (or a handshake and a
  // memory event), so a test can fail when its window was not reached
  int unsigned offsets_seen[int];

  // A round that has not finished in this many cycles is taken as a hang. It is far
  // shorter than the response bound, which grows with the latency seen.
  localparam longint ROUND_LIMIT = 6000;

  // About twice the longest test, of which the clean and invalidate at the end take half
  localparam longint BUDGET = 120_000;

  localparam int unsigned OWN_PART = 6;  // partition with a one-way mask
  localparam logic [15:0] OWN_MASK = 16'h0010;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  virtual task run();
    env.wait_ready();
    env.cycle_limit = env.cycle + BUDGET;
    case (variant)
      "same_line": same_line();
      "join_fill": join_sweep(1'b0, 1'b0);
      "join_fail": join_sweep(1'b1, 1'b0);
      "busy_tag": join_sweep(1'b0, 1'b1);
      "writeback_b": writeback_b();
      "set_wait": set_wait();
      "stale_hit": stale_hit();
      "reset": reset_sweep();
      default: fail($sformatf("unknown race variant %s", variant));
    endcase
  endtask

  // WAITING
  // Stop the test with a state dump, and keep this thread from going on meanwhile
  task hang(string reason);
    lgn_report::fail_and_finish(reason);
    forever env.wait_cycles(1);
  endtask

  task wait_all(lgn_tb_request requests[$], string what, longint limit = ROUND_LIMIT);
    longint start = env.cycle;
    foreach (requests[index]) begin
      while (!requests[index].done) begin
        if (env.cycle - start > limit)
          hang($sformatf(
               "%s: %s not answered within %0d cycles", what, requests[index].describe(), limit));
        env.wait_cycles(1);
      end
    end
  endtask

  task wait_fill_issued(int unsigned slice, line_addr_t line, int unsigned reads_before, string what);
    longint start = env.cycle;
    while (env.mem[slice].reads_of(line) == reads_before) begin
      if (env.cycle - start > ROUND_LIMIT) hang($sformatf("%s: no fill of line %h", what, line));
      env.wait_cycles(1);
    end
  endtask

  // Every held read of the slice past its latency, so a release lets it through at once
  task wait_reads_due(int unsigned slice);
    bit waiting = 1'b1;
    while (waiting) begin
      waiting = 1'b0;
      foreach (env.mem[slice].read_queue[index])
        if (env.mem[slice].read_queue[index].ready_cycle > env.cycle) waiting = 1'b1;
      env.wait_cycles(1);
    end
  endtask

  // Cycle of the last R beat of the open read of a line
  task watch_fill_end(int unsigned slice, line_addr_t line, output longint when);
    longint start = env.cycle;
    while (env.mem[slice].reads_open.exists(line) && env.mem[slice].reads_open[line] != 0) begin
      if (env.cycle - start > ROUND_LIMIT)
        hang($sformatf("fill of line %h still open after %0d cycles", line, ROUND_LIMIT));
      env.wait_cycles(1);
    end
    when = env.cycle;
  endtask

  // Cycle of the B of the open write of a line
  task watch_write_end(int unsigned slice, line_addr_t line, output longint when);
    longint start = env.cycle;
    while (env.mem[slice].writes_open.exists(line) && env.mem[slice].writes_open[line] != 0) begin
      if (env.cycle - start > ROUND_LIMIT)
        hang($sformatf("write of line %h still open after %0d cycles", line, ROUND_LIMIT));
      env.wait_cycles(1);
    end
    when = env.cycle;
  endtask

  // CHECKS
  function void expect_type(lgn_tb_request request, lgn_rsp_type_e wanted, string what);
    if (request.dropped) fail($sformatf("%s: %s got no response", what, request.describe()));
    else if (request.rtype != wanted)
      fail($sformatf(
           "%s: %s answered %s, expected %s",
           what,
           request.describe(),
           request.rtype.name(),
           wanted.name()
           ));
  endfunction

  function lgn_rsp_type_e normal_type(lgn_tb_request request);
    return request.is_write() ? RSP_ACK : RSP_DATA;
  endfunction

  function void note_offset(longint offset);
    if (!offsets_seen.exists(int'(offset))) offsets_seen[int'(offset)] = 0;
    offsets_seen[int'(offset)]++;
  endfunction

  function void expect_offsets(string what, int low, int high);
    string seen = "";
    foreach (offsets_seen[offset]) seen = {seen, $sformatf(" %0d:%0d", offset, offsets_seen[offset])};
    lgn_report::info($sformatf("%s, offset:rounds%s", what, seen));
    for (int offset = low; offset <= high; offset++)
      if (!offsets_seen.exists(offset))
        fail($sformatf("%s: no round at offset %0d, the window was not covered", what, offset));
    offsets_seen.delete();
  endfunction

  // SETUP
  function lgn_tb_request own_bytes(line_addr_t line, int unsigned port, int unsigned part = 0);
    return lgn_tb_request::make_write(lgn_env::addr_of(line, port * 8), 7, part);
  endfunction

  // Full-line writes of one partition into whole sets, so every later miss there has a
  // dirty victim
  task fill_dirty(int unsigned slices[$], int unsigned sets[$], int unsigned first_tag,
                  ref line_addr_t lines[$]);
    lgn_tb_request requests[$];
    foreach (sets[index]) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        line_addr_t line = env.line_in(slices[index], sets[index], first_tag + way);
        lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        env.port[(index+way)%NUM_PORTS].send(request);
        requests.push_back(request);
        lines.push_back(line);
      end
    end
    wait_all(requests, "dirty set fill", 20 * ROUND_LIMIT);
  endtask

  // Every line read once more after the traffic, from memory if it was evicted
  task read_back(line_addr_t lines[$]);
    lgn_tb_request requests[$];
    foreach (lines[index]) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(lines[index]), 63, 0);
      env.port[index%NUM_PORTS].send(request);
      requests.push_back(request);
    end
    wait_all(requests, "read back", 20 * ROUND_LIMIT);
    foreach (requests[index]) expect_type(requests[index], RSP_DATA, "read back");
  endtask

  // TRACKERS STILL THERE
  // Misses into fresh sets with every fill held take each tracker that their class may use
  // (64 less the other class's reserve and the maintenance reserve). A tracker of that
  // class that was never freed shows as one admitted request fewer. Reads and partial
  // writes are counted separately, because each class's reserve hides a lost tracker of
  // the other class.
  task expect_trackers(int unsigned slices[$], int unsigned first_set);
    int unsigned wanted = NUM_TRK - CLASS_RESERVE - MAINT_RESERVE;
    int unsigned outstanding_before[NUM_PORTS];
    env.drain();
    foreach (env.port[index]) begin
      outstanding_before[index] = env.port[index].max_outstanding;
      env.port[index].max_outstanding = 128;
    end
    for (int unsigned cls = 0; cls < 2; cls++) begin
      lgn_tb_request requests[NUM_SLICES][$];
      lgn_tb_request all[$];
      foreach (slices[index]) env.mem[slices[index]].hold_reads = 1;
      for (int unsigned count = 0; count < 72; count++) begin
        foreach (slices[index]) begin
          line_addr_t line = env.line_in(slices[index], first_set + cls * 80 + count, 400);
          lgn_tb_request request = (cls == 0) ?
              lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0) :
              lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 7, 0);
          env.port[(count+index)%NUM_PORTS].send(request);
          requests[slices[index]].push_back(request);
          all.push_back(request);
        end
      end
      env.wait_cycles(1500);
      foreach (slices[index]) begin
        int unsigned slice = slices[index];
        int unsigned admitted = 0;
        foreach (requests[slice][position])
          if (requests[slice][position].accept_cycle >= 0 && requests[slice][position].retries == 0)
            admitted++;
        if (admitted != wanted)
          fail($sformatf(
               "slice %0d admitted %0d held %s, expected %0d",
               slice,
               admitted,
               cls == 0 ? "reads" : "partial writes",
               wanted
               ));
        env.mem[slice].hold_reads = 0;
      end
      wait_all(all, "tracker check", 4 * ROUND_LIMIT);
      foreach (all[index]) expect_type(all[index], normal_type(all[index]), "tracker check");
    end
    foreach (env.port[index]) env.port[index].max_outstanding = outstanding_before[index];
    lgn_report::info($sformatf("trackers checked in %0d slices", slices.size()));
  endtask

  function void all_slices(ref int unsigned slices[$]);
    slices.delete();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) slices.push_back(slice);
  endfunction

  // TWO REQUESTS TO ONE LINE
  // A new line of a set of dirty lines is missed by two ports 0 to 6 cycles apart, so the
  // second lookup meets the first's miss in every stage up to its tracker update and the
  // victim's write-back. Writes of the two ports take disjoint bytes.
  task same_line();
    localparam int unsigned KINDS = 6;
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned sets[$];
    int unsigned rounds = KINDS * 7;
    env.full_flush_at_end = 1;

    for (int unsigned round = 0; round < rounds; round++) begin
      slices.push_back(round % NUM_SLICES);
      sets.push_back(20 + round);
    end
    fill_dirty(slices, sets, 0, lines);

    for (int unsigned round = 0; round < rounds && lgn_report::failures == 0; round++) begin
      int unsigned kind = round % KINDS;
      int unsigned gap = round / KINDS;
      int unsigned first_port = round % NUM_PORTS;
      int unsigned second_port = (round + 3) % NUM_PORTS;
      line_addr_t line = env.line_in(slices[round], sets[round], 100);
      lgn_tb_request first;
      lgn_tb_request second;
      lgn_tb_request both[$];
      case (kind)
        0: begin
          first  = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
          second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1);
        end
        1: begin
          first  = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
          second = own_bytes(line, second_port, 1);
        end
        2: begin
          first  = own_bytes(line, first_port, 0);
          second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1);
        end
        3: begin
          first  = own_bytes(line, first_port, 0);
          second = own_bytes(line, second_port, 1);
        end
        4: begin
          first  = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
          second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1);
        end
        default: begin
          first  = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
          second = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 1);
        end
      endcase
      env.port[first_port].send(first);
      env.wait_cycles(gap);
      env.port[second_port].send(second);
      both.push_back(first);
      both.push_back(second);
      wait_all(both, $sformatf("round %0d", round));
      expect_type(first, normal_type(first), $sformatf("round %0d", round));
      expect_type(second, normal_type(second), $sformatf("round %0d", round));
      note_offset(second.accept_cycle - first.accept_cycle);
      lines.push_back(line);
    end
    expect_offsets("second handshake after the first", 0, 6);
    read_back(lines);
    all_slices(slices);
    expect_trackers(slices, 300);
  endtask

  // JOIN AROUND A FILL
  // A line's fill is held, then let through, and another request to the line is sent at
  // every cycle of a window around the fill's last R beat. It joins the chain while the
  // chain's tail is still waiting, in the cycle its entry ends, or after. With
  // park_members, requests parked behind the head are woken by the fill and issue ahead
  // of the head's install, so they look up the line while its way is still busy.
  task join_round(int unsigned round, int offset, bit writer_head, bit fail_fill,
                  int unsigned members, ref line_addr_t lines[$]);
    int unsigned slice = round % NUM_SLICES;
    line_addr_t line = env.line_in(slice, 30 + round, 100);
    int unsigned reads_before = env.mem[slice].reads_of(line);
    lgn_tb_request head;
    lgn_tb_request joiner;
    lgn_tb_request requests[$];
    longint fill_end;
    string what = $sformatf("round %0d", round);

    env.mem[slice].hold_reads = 1;
    if (fail_fill) env.mem[slice].error_next_reads = 1;
    head = writer_head ? own_bytes(line, 0) : lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(head);
    wait_fill_issued(slice, line, reads_before, what);
    for (int unsigned member = 0; member < members; member++) begin
      lgn_tb_request request = (member % 2 == 0) ?
          lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0) : own_bytes(line, 1 + member);
      env.port[1+member].send(request);
      requests.push_back(request);
      env.wait_cycles(member);
    end
    env.wait_cycles(20);
    wait_reads_due(slice);

    joiner = (round / 2 % 2 == 0) ? lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1) :
        own_bytes(line, 7, 1);
    fork
      begin
        env.wait_cycles(1);
        watch_fill_end(slice, line, fill_end);
      end
      begin
        if (offset < 0) begin
          env.port[7].send(joiner);
          env.wait_cycles(-offset);
          env.mem[slice].hold_reads = 0;
        end else begin
          env.mem[slice].hold_reads = 0;
          env.wait_cycles(offset);
          env.port[7].send(joiner);
        end
      end
    join
    requests.push_back(joiner);
    requests.push_back(head);
    wait_all(requests, what);

    expect_type(head, fail_fill ? RSP_ERROR : normal_type(head), what);
    foreach (requests[index])
      if (requests[index] != head)
        expect_type(requests[index], normal_type(requests[index]), what);
    note_offset(joiner.accept_cycle - fill_end);
    lgn_report::info($sformatf(
                     "%s: joiner taken at %0d, fill ended at %0d", what, joiner.accept_cycle, fill_end));
    lines.push_back(line);
  endtask

  task join_sweep(bit fail_fill, bit park_members);
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned round = 0;
    env.full_flush_at_end = !fail_fill;
    env.flush_at_end = fail_fill;
    for (int offset = -14; offset <= 6 && lgn_report::failures == 0; offset++) begin
      for (int unsigned writer_head = 0; writer_head < 2; writer_head++) begin
        int unsigned members = park_members ? 1 + round % 3 : round / 4 % 2;
        join_round(round, offset, writer_head, fail_fill, members, lines);
        round++;
      end
    end
    expect_offsets("joiner's handshake after the fill's last R beat", -12, 4);
    read_back(lines);
    all_slices(slices);
    expect_trackers(slices, 300);
  endtask

  // READ OF A LINE BEING WRITTEN BACK
  // A full-line write misses into a set of dirty lines, so its tracker is done with
  // everything but the victim's write-back. The B is held, then let through, and a read
  // of the victim is sent at every cycle of a window around the B. Partial writes that
  // evict dirty lines follow as soon as both the read and the B have been taken, so a
  // tracker freed too early is taken again and its victim line is overwritten while the
  // read may still need it. On half the rounds the reader's port stops taking responses
  // for a while.
  task writeback_round(int unsigned round, int offset, bit stall_reader,
                       ref line_addr_t lines[$]);
    int unsigned slice = 0;
    int unsigned set = 40 + round;
    line_addr_t line = env.line_in(slice, set, 100);
    int unsigned writes_before;
    lgn_tb_request miss;
    lgn_tb_request reader;
    lgn_tb_request requests[$];
    line_addr_t victim;
    longint b_cycle = -1;
    longint start;
    string what = $sformatf("round %0d", round);

    start = env.cycle;
    while (!env.mem[slice].idle()) begin
      if (env.cycle - start > ROUND_LIMIT) hang($sformatf("%s: memory of slice %0d not idle", what, slice));
      env.wait_cycles(1);
    end
    env.mem[slice].b_valid_percent = 0;
    writes_before = env.mem[slice].writes;
    miss = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(miss);
    start = env.cycle;
    while (env.mem[slice].writes == writes_before || !miss.done ||
           env.mem[slice].write_queue.size() != 0) begin
      if (env.cycle - start > ROUND_LIMIT) hang($sformatf("%s: no write-back of a dirty victim", what));
      env.wait_cycles(1);
    end
    expect_type(miss, RSP_ACK, what);
    if (env.mem[slice].b_queue.size() != 1)
      fail($sformatf("%s: %0d write responses waiting, expected one", what, env.mem[slice].b_queue.size()));
    victim = env.mem[slice].last_aw_line;
    env.wait_cycles(16);

    reader = lgn_tb_request::make_read(lgn_env::addr_of(victim), 63, 0);
    fork
      begin
        env.wait_cycles(1);
        watch_write_end(slice, victim, b_cycle);
      end
      begin
        if (offset < 0) begin
          env.port[1].send(reader);
          env.wait_cycles(-offset);
          env.mem[slice].b_valid_percent = 100;
        end else begin
          env.mem[slice].b_valid_percent = 100;
          env.wait_cycles(offset);
          env.port[1].send(reader);
        end
        while (reader.accept_cycle < 0 || b_cycle < 0) env.wait_cycles(1);
        for (int unsigned index = 0; index < 4; index++) begin
          line_addr_t other = env.line_in(slice, set - 1, 200 + 4 * round + index);
          lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(other), 31, 0);
          env.port[2+index].send(request);
          requests.push_back(request);
          lines.push_back(other);
        end
        if (stall_reader) begin
          env.port[1].response_ready_percent = 0;
          env.wait_cycles(80);
          env.port[1].response_ready_percent = 100;
        end
      end
    join
    requests.push_back(reader);
    wait_all(requests, what);
    foreach (requests[index]) expect_type(requests[index], normal_type(requests[index]), what);
    note_offset(reader.accept_cycle - b_cycle);
    lgn_report::info($sformatf("%s: reader taken at %0d, B at %0d", what, reader.accept_cycle, b_cycle));
    lines.push_back(line);
    lines.push_back(victim);
  endtask

  task writeback_b();
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned sets[$];
    int unsigned round = 0;
    env.full_flush_at_end = 1;
    env.mem[0].reorder = 0;

    // One dirty set for each round, and one below them for the first round's evictions
    for (int unsigned set = 39; set < 40 + 2 * 21; set++) begin
      slices.push_back(0);
      sets.push_back(set);
    end
    fill_dirty(slices, sets, 0, lines);

    // Two rounds with the read well ahead of the B, so it is answered from the victim line
    for (int offset = -16; offset <= 4 && lgn_report::failures == 0; offset++) begin
      for (int unsigned stall_reader = 0; stall_reader < 2; stall_reader++) begin
        writeback_round(round, (offset == -16) ? -60 : (offset == -15) ? -40 : offset,
                        stall_reader, lines);
        round++;
      end
    end
    expect_offsets("reader's handshake after the victim's B", -12, 2);
    if (env.model.reads_during_writeback == 0)
      fail("no read was answered while its line was being written back");
    lgn_report::info($sformatf(
                     "%0d reads answered while their line was being written back",
                     env.model.reads_during_writeback
                     ));
    read_back(lines);
    slices.delete();
    slices.push_back(0);
    expect_trackers(slices, 300);
  endtask

  // SET WAIT AGAINST THE END OF AN ALLOCATION
  // A partition may allocate one way. Its first miss in a set takes that way, and a
  // second miss to another line of the set is sent at every cycle of a window around the
  // first's fill (or, for a full-line write, around its lookup), on odd rounds with a
  // third miss one cycle behind it. The first miss is a read, a partial write, a full-line
  // write or a read whose fill fails.
  task set_wait_round(int unsigned round, int unsigned kind, int offset, ref line_addr_t lines[$]);
    int unsigned slice = round % NUM_SLICES;
    int unsigned set = 100 + round;
    line_addr_t first_line = env.line_in(slice, set, 100);
    line_addr_t second_line = env.line_in(slice, set, 101);
    line_addr_t third_line = env.line_in(slice, set, 102);
    int unsigned reads_before = env.mem[slice].reads_of(first_line);
    bit has_fill = kind != 2;
    lgn_tb_request first;
    lgn_tb_request second;
    lgn_tb_request third;
    lgn_tb_request requests[$];
    longint fill_end;
    string what = $sformatf("round %0d", round);

    case (kind)
      0, 3: first = lgn_tb_request::make_read(lgn_env::addr_of(first_line), 63, OWN_PART);
      1: first = own_bytes(first_line, 0, OWN_PART);
      default: first = lgn_tb_request::make_write(lgn_env::addr_of(first_line), 63, OWN_PART);
    endcase
    second = (round % 2 == 0) ?
        lgn_tb_request::make_read(lgn_env::addr_of(second_line), 63, OWN_PART) :
        own_bytes(second_line, 1, OWN_PART);
    third = lgn_tb_request::make_read(lgn_env::addr_of(third_line), 63, OWN_PART);

    if (has_fill) begin
      env.mem[slice].hold_reads = 1;
      if (kind == 3) env.mem[slice].error_next_reads = 1;
      env.port[0].send(first);
      wait_fill_issued(slice, first_line, reads_before, what);
      env.wait_cycles(20);
      wait_reads_due(slice);
      fork
        begin
          env.wait_cycles(1);
          watch_fill_end(slice, first_line, fill_end);
        end
        begin
          if (offset < 0) begin
            env.port[1].send(second);
            env.wait_cycles(-offset);
            env.mem[slice].hold_reads = 0;
          end else begin
            env.mem[slice].hold_reads = 0;
            env.wait_cycles(offset);
            env.port[1].send(second);
          end
          if (round % 2 == 1) begin
            env.wait_cycles(1);
            env.port[2].send(third);
            requests.push_back(third);
          end
        end
      join
    end else begin
      // A full-line write has no fill, so the window is taken from its own handshake
      env.port[0].send(first);
      env.wait_cycles(offset + 14);
      env.port[1].send(second);
      if (round % 2 == 1) begin
        env.wait_cycles(1);
        env.port[2].send(third);
        requests.push_back(third);
      end
    end
    requests.push_back(first);
    requests.push_back(second);
    wait_all(requests, what);
    if (has_fill) begin
      note_offset(second.accept_cycle - fill_end);
      lgn_report::info($sformatf(
                       "%s: second miss taken at %0d, fill ended at %0d",
                       what,
                       second.accept_cycle,
                       fill_end
                       ));
    end
    expect_type(first, (kind == 3) ? RSP_ERROR : normal_type(first), what);
    expect_type(second, normal_type(second), what);
    if (round % 2 == 1) expect_type(third, RSP_DATA, what);
    lines.push_back(first_line);
    lines.push_back(second_line);
    lines.push_back(third_line);
  endtask

  task set_wait();
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned round = 0;
    bit slverr;
    env.flush_at_end = 1;
    env.regs.set_way_mask(OWN_PART, OWN_MASK, slverr);
    if (slverr) fail("one-way mask refused");
    env.regs.end_interval();
    for (int unsigned kind = 0; kind < 4; kind++) begin
      offsets_seen.delete();
      for (int offset = -14; offset <= 6 && lgn_report::failures == 0; offset++) begin
        set_wait_round(round, kind, offset, lines);
        round++;
      end
      if (kind != 2)
        expect_offsets($sformatf("kind %0d: second miss's handshake after the fill's last R beat",
                                 kind), -12, 4);
    end
    read_back(lines);
    all_slices(slices);
    expect_trackers(slices, 300);
  endtask

  // HIT ON THE WAY THAT THE LOOKUP AHEAD TAKES
  // A set is filled in order, so its first line has the highest hit gap and is the next
  // victim. A miss to a new line takes that way, and a request to the old line follows 0
  // to 6 cycles behind, so its hit goes stale in each stage. The old line is clean or
  // dirty, the miss a read or a full-line write, the follower a read or a partial write.
  task stale_hit();
    localparam int unsigned KINDS = 8;
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned rounds = KINDS * 7;
    int unsigned evicted = 0;
    lgn_tb_request requests[$];
    env.full_flush_at_end = 1;

    for (int unsigned round = 0; round < rounds; round++) begin
      line_addr_t line = env.line_in(round % NUM_SLICES, 200 + round, 0);
      lgn_tb_request request = (round % 2 == 1) ?
          lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0) :
          lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[round%NUM_PORTS].send(request);
      requests.push_back(request);
      lines.push_back(line);
    end
    wait_all(requests, "oldest lines", 20 * ROUND_LIMIT);
    requests.delete();
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned way = 1; way < NUM_WAYS; way++) begin
        line_addr_t line = env.line_in(round % NUM_SLICES, 200 + round, way);
        lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
        env.port[(round+way)%NUM_PORTS].send(request);
        requests.push_back(request);
        lines.push_back(line);
      end
    end
    wait_all(requests, "rest of the sets", 20 * ROUND_LIMIT);

    for (int unsigned round = 0; round < rounds && lgn_report::failures == 0; round++) begin
      int unsigned kind = round % KINDS;
      int unsigned gap = round / KINDS;
      int unsigned slice = round % NUM_SLICES;
      int unsigned miss_port = (round / NUM_SLICES) % NUM_PORTS;
      int unsigned follower_port = (miss_port + 5) % NUM_PORTS;
      line_addr_t oldest = env.line_in(slice, 200 + round, 0);
      line_addr_t fresh = env.line_in(slice, 200 + round, 100);
      lgn_tb_request miss;
      lgn_tb_request follower;
      lgn_tb_request both[$];
      string what = $sformatf("round %0d", round);
      int unsigned writes_before = env.mem[slice].writes_of(oldest);
      miss = (kind / 2 % 2 == 1) ? lgn_tb_request::make_write(lgn_env::addr_of(fresh), 63, 0) :
          lgn_tb_request::make_read(lgn_env::addr_of(fresh), 63, 0);
      follower = (kind / 4 == 1) ? own_bytes(oldest, follower_port) :
          lgn_tb_request::make_read(lgn_env::addr_of(oldest), 63, 0);
      env.port[miss_port].send(miss);
      env.wait_cycles(gap);
      env.port[follower_port].send(follower);
      both.push_back(miss);
      both.push_back(follower);
      wait_all(both, what);
      expect_type(miss, normal_type(miss), what);
      expect_type(follower, normal_type(follower), what);
      note_offset(follower.accept_cycle - miss.accept_cycle);
      if (kind % 2 == 1 && env.mem[slice].writes_of(oldest) != writes_before) evicted++;
      lines.push_back(fresh);
    end
    expect_offsets("follower's handshake after the miss", 0, 6);

    // A dirty oldest line shows at the ports whether the miss took its way
    lgn_report::info($sformatf("oldest line written back in %0d of %0d rounds", evicted, rounds / 2));
    if (evicted == 0) fail("the miss never took the oldest line's way, the case was not reached");
    read_back(lines);
    all_slices(slices);
    expect_trackers(slices, 300);
  endtask

  // RESET WITH REQUESTS IN EVERY STAGE
  // A burst of misses, chain joins, victim reads and set conflicts is sent, and reset
  // comes 0 to 33 cycles later, so it finds the burst anywhere from the ports to the
  // outcome register, the fills and the write-backs. Requests queued during the reset are
  // offered from the cycle it ends and are taken in the first cycle of ready.
  task reset_sweep();
    lgn_tb_request first[$];
    line_addr_t lines[$];
    int unsigned slices[$];
    int unsigned sets[$];
    logic [31:0] id;
    bit slverr;
    env.full_flush_at_end = 1;

    for (int unsigned round = 0; round < 12 && lgn_report::failures == 0; round++) begin
      int unsigned slice = round % NUM_SLICES;
      int unsigned set = 60 + round;
      line_addr_t line = env.line_in(slice, set, 100);
      lgn_tb_request burst[$];
      lines.delete();
      slices.delete();
      sets.delete();
      slices.push_back(slice);
      sets.push_back(set);
      fill_dirty(slices, sets, 0, lines);

      burst.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      burst.push_back(own_bytes(line, 1));
      burst.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1));
      burst.push_back(lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(slice, set, 101)), 63, 0));
      burst.push_back(lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 102)), 63, 0));
      burst.push_back(lgn_tb_request::make_read(lgn_env::addr_of(lines[0]), 63, 0));
      burst.push_back(own_bytes(lines[1], 6));
      burst.push_back(lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 103)), 63, 2));
      foreach (burst[index]) env.port[index].send(burst[index]);
      env.wait_cycles(3 * round);

      fork
        env.reset_dut(2 + round % 4);
      join_none
      env.wait_cycles(2);

      // Queued during reset, so offered from the first cycle after it
      first.delete();
      first.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      first.push_back(own_bytes(line, 1));
      first.push_back(lgn_tb_request::make_read(lgn_env::addr_of(lines[0]), 63, 0));
      first.push_back(lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 101)), 63, 0));
      first.push_back(lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(slice, set, 104)), 63, 0));
      first.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1));
      first.push_back(own_bytes(lines[1], 6));
      first.push_back(lgn_tb_request::make_read(lgn_env::addr_of(env.line_in((slice + 1) % NUM_SLICES, set, 0)), 63, 0));
      foreach (first[index]) env.port[index].send(first[index]);
      env.apb.read(REG_ID, id, slverr);
      if (slverr || id != LGN_ID_VALUE)
        fail($sformatf("round %0d: ID read in the first cycle after reset: %h, PSLVERR %0b", round, id,
                       slverr));
      wait_all(first, $sformatf("round %0d after reset", round));
      foreach (first[index])
        expect_type(first[index], normal_type(first[index]), $sformatf("round %0d after reset", round));
      note_offset(first[0].accept_cycle - env.reset_release_cycle);
      env.drain();
    end
    expect_offsets("first handshake after the release of rst_ni", 0, -1);
    lgn_report::info($sformatf("%0d resets", env.resets));
    all_slices(slices);
    expect_trackers(slices, 300);
  endtask
endclass
