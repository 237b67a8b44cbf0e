// Requests that meet on one line, one set or one way
class lgn_test_hazard extends lgn_test;
  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  // Cycle budgets from each test's traffic, at a few hundred cycles per request that
  // waits for a fill and a write-back, plus the response bound for the last of them
  function longint budget();
    case (variant)
      "writeback_hit": return 40_000;
      "chains": return 80_000;
      "chains_evict": return 120_000;
      "same_cycle_miss": return 60_000;
      "read_write_one_port": return 60_000;
      "tp_read_twice": return 40_000;
      "tp_write_reads": return 60_000;
      "tp_victim_writes": return 60_000;
      default: return 3_000_000;
    endcase
  endfunction

  // An AXI burst left open this long is a hang. The response bound of the bench grows with
  // the latency seen, so it would never fire on one.
  longint burst_limit = 5000;

  function longint oldest_burst(int unsigned slice, output string what);
    longint oldest = 0;
    what = "";
    foreach (env.mem[slice].read_queue[index]) begin
      if (!env.mem[slice].read_queue[index].stray &&
          env.cycle - env.mem[slice].read_queue[index].valid_cycle > oldest) begin
        oldest = env.cycle - env.mem[slice].read_queue[index].valid_cycle;
        what   = $sformatf("read of line %h", env.mem[slice].read_queue[index].line);
      end
    end
    foreach (env.mem[slice].write_queue[index]) begin
      if (env.cycle - env.mem[slice].write_queue[index].valid_cycle > oldest) begin
        oldest = env.cycle - env.mem[slice].write_queue[index].valid_cycle;
        what = $sformatf(
            "write of line %h with %0d of 2 W beats",
            env.mem[slice].write_queue[index].line,
            env.mem[slice].write_queue[index].beats
        );
      end
    end
    return oldest;
  endfunction

  task watch_bursts();
    forever begin
      env.wait_cycles(256);
      foreach (env.mem[slice]) begin
        string  what;
        longint age = oldest_burst(slice, what);
        if (age > burst_limit) begin
          fail($sformatf("slice %0d: %s open for %0d cycles", slice, what, age));
          $display("TEST FAILED: %s", lgn_report::first_reason);
          $finish;
        end
      end
    end
  endtask

  virtual task run();
    env.wait_ready();
    env.cycle_limit = env.cycle + budget();
    fork
      watch_bursts();
    join_none
    case (variant)
      "writeback_hit": writeback_hit();
      "chains": chains(1'b0);
      "chains_evict": chains(1'b1);
      "same_cycle_miss": same_cycle_miss();
      "hot_line": hot_line();
      "one_way_wait": one_way_wait();
      "flush_under_misses": flush_under_misses(1'b0);
      "invalidate_under_misses": flush_under_misses(1'b1);
      "maint_scopes": maint_scopes();
      "read_write_one_port": read_write_one_port();
      "tp_read_twice": tp_read_twice();
      "tp_write_reads": tp_write_reads();
      "tp_victim_writes": tp_victim_writes();
      default: fail($sformatf("unknown hazard variant %s", variant));
    endcase
  endtask

  // Read every line back after the traffic, which shows lost or stale bytes without a
  // flush. Lines evicted meanwhile are read from memory.
  task read_back(line_addr_t lines[$]);
    env.wait_ports_idle();
    foreach (lines[index]) begin
      while (env.port[index%NUM_PORTS].outstanding_count() +
             env.port[index%NUM_PORTS].pending.size() >= 4)
      env.wait_cycles(1);
      env.port[index%NUM_PORTS].send(lgn_tb_request::make_read(lgn_env::addr_of(lines[index]), 63, 0
                                     ));
    end
    env.wait_ports_idle();
  endtask

  task lines_of_set(int unsigned slice, int unsigned set, int unsigned first_tag,
                    int unsigned count, ref line_addr_t lines[$]);
    for (int unsigned index = 0; index < count; index++)
      lines.push_back(env.line_in(slice, set, first_tag + index));
  endtask

  // Fill a set of one slice with full-line writes of one partition
  task fill_set_dirty(int unsigned slice, int unsigned set, int unsigned part,
                      int unsigned first_tag, int unsigned count = NUM_WAYS);
    lgn_tb_request request;
    for (int unsigned index = 0; index < count; index++)
      write(index % NUM_PORTS, env.line_in(slice, set, first_tag + index), part, request);
  endtask

  // HIT ON A LINE IN THE WRITE-BACK BUFFER
  task writeback_hit();
    lgn_tb_request miss;
    lgn_tb_request readers[$];
    lgn_tb_request writer;
    line_addr_t victim;
    int unsigned writes_before;
    int unsigned reads_before;

    fill_set_dirty(0, 21, 0, 0);
    env.mem[0].w_ready_percent = 0;
    writes_before = env.mem[0].writes;
    miss = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 21, 40)), 63, 0);
    env.port[0].send(miss);
    while (env.mem[0].writes == writes_before) begin
      env.wait_cycles(1);
      if (miss.done && env.cycle - miss.done_cycle > 2000) begin
        fail("a miss into a set of 16 dirty lines caused no write-back");
        env.mem[0].w_ready_percent = 100;
        return;
      end
    end
    victim = env.mem[0].last_aw_line;
    env.wait_cycles(20);

    // Readers on several ports, some slow to take their responses
    reads_before = env.mem[0].reads;
    for (int unsigned index = 1; index < 5; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(victim), 63, 0);
      env.port[index].response_ready_percent = (index % 2 == 0) ? 10 : 100;
      env.port[index].send(request);
      readers.push_back(request);
    end
    writer = lgn_tb_request::make_write(lgn_env::addr_of(victim, 4), 11, 0);
    env.port[5].send(writer);
    env.wait_cycles(600);
    foreach (readers[index]) begin
      if (!readers[index].done) fail("read of a line in the write-back buffer waited for memory");
    end
    if (writer.done) fail("write to a line in the write-back buffer finished before its B");
    env.mem[0].w_ready_percent = 100;
    env.wait_ports_idle();
    if (env.model.reads_during_writeback == 0)
      fail("no read completed while its line was being written back");
    foreach (env.port[index]) env.port[index].response_ready_percent = 100;
    // The write missed after the B and allocated the line again
    read_expect(6, victim, 1'b1, "victim after the write");
    begin
      line_addr_t lines[$];
      lines_of_set(0, 21, 0, NUM_WAYS, lines);
      lines.push_back(env.line_in(0, 21, 40));
      read_back(lines);
    end
  endtask

  // SAME-LINE CHAINS ACROSS PORTS AND CLASSES
  // Every port writes its own eight bytes, so the final line does not depend on the
  // order between ports and classes
  task chains(bit evict);
    line_addr_t lines[$];
    int unsigned per_port = evict ? 30 : 60;
    int unsigned ports_done = 0;
    lines.push_back(env.line_in(3, 44, 0));
    if (evict) begin
      fill_set_dirty(3, 44, 1, 10);
      lines.push_back(env.line_in(3, 44, 1));
      for (int unsigned index = 0; index < 20; index++)
      lines.push_back(env.line_in(3, 44, 30 + index));
    end
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port_index = index;
      fork
        begin
          for (int unsigned count = 0; count < per_port; count++) begin
            line_addr_t line = lines[lgn_random::range(0, lines.size()-1)];
            lgn_tb_request request;
            int unsigned choice = lgn_random::range(0, 2);
            if (evict && lgn_random::percent(50)) line = lines[0];
            if (choice == 0) begin
              request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, port_index % 3);
            end else begin
              request = lgn_tb_request::make(
                  choice == 1 ? OPC_WRITE : OPC_STASH,
                  lgn_env::addr_of(
                      line, port_index * 8
                  ),
                  7,
                  port_index % 3
              );
            end
            while (env.port[port_index].outstanding_count() + env.port[port_index].pending.size() >= 4)
            env.wait_cycles(1);
            env.port[port_index].send(request);
            env.wait_cycles(lgn_random::range(0, 3));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done != NUM_PORTS) env.wait_cycles(1);
    env.wait_ports_idle();
    if (evict) lines_of_set(3, 44, 10, NUM_WAYS, lines);
    read_back(lines);
  endtask

  // Two ports miss on one new line in the same cycle, in a set of dirty lines
  task same_cycle_miss();
    line_addr_t lines[$];
    fill_set_dirty(5, 60, 0, 0);
    lines_of_set(5, 60, 0, NUM_WAYS, lines);
    for (int unsigned round = 0; round < 24 && lgn_report::failures == 0; round++) begin
      line_addr_t line = env.line_in(5, 60, 100 + round);
      lgn_tb_request first;
      lgn_tb_request second;
      int unsigned port_index = round % NUM_PORTS;
      first = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      if (round % 3 == 0) second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1);
      else if (round % 3 == 1)
        second = lgn_tb_request::make_write(lgn_env::addr_of(line, 40), 7, 1);
      else second = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 1);
      env.port[port_index].send(first);
      env.port[(port_index+1)%NUM_PORTS].send(second);
      while (!first.done || !second.done) env.wait_cycles(1);
      lines.push_back(line);
      if (round % 2 == 0) begin
        fill_set_dirty(5, 60, 0, 200 + round * 16, 4);
        lines_of_set(5, 60, 200 + round * 16, 4, lines);
      end
    end
    read_back(lines);
  endtask

  // Eight ports read one resident line
  task hot_line();
    lgn_tb_request request;
    line_addr_t line = env.line_in(2, 70, 0);
    int unsigned reads_before;
    longint start;
    write(0, line, 0, request);
    reads_before = memory_reads();
    start = env.cycle;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      for (int unsigned count = 0; count < 100; count++)
      env.port[index].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    end
    env.wait_ports_idle();
    if (memory_reads() != reads_before) fail("reads of a resident line went to memory");
    lgn_report::info($sformatf("800 reads of one line took %0d cycles", env.cycle - start));
  endtask

  // One allowed way with an allocation in flight: the next miss waits for the set
  task one_way_wait();
    bit slverr;
    lgn_tb_request first;
    lgn_tb_request second;
    env.regs.set_way_mask(5, 16'h0001, slverr);
    env.regs.end_interval();
    for (int unsigned round = 0; round < 3; round++) begin
      line_addr_t line_a = env.line_in(0, 33, 2 * round);
      line_addr_t line_b = env.line_in(0, 33, 2 * round + 1);
      env.mem[0].hold_reads = 1;
      if (round == 1) first = lgn_tb_request::make_write(lgn_env::addr_of(line_a), 63, 5);
      else first = lgn_tb_request::make_read(lgn_env::addr_of(line_a), 63, 5);
      if (round == 2) env.mem[0].error_next_reads = 1;
      env.port[0].send(first);
      env.wait_cycles(60);
      second = lgn_tb_request::make_read(lgn_env::addr_of(line_b), 63, 5);
      env.port[1].send(second);
      env.wait_cycles(500);
      env.mem[0].hold_reads = 0;
      while (!first.done || !second.done) env.wait_cycles(1);
      if (round == 2 && first.rtype != RSP_ERROR)
        fail("fill with an RRESP error did not give ERROR");
      if (second.rtype != RSP_DATA)
        fail($sformatf("round %0d: waiting miss got %s", round, second.rtype.name()));
    end
  endtask

  // A full flush while partial-write misses wait for their fills
  task flush_under_misses(bit invalidate);
    lgn_tb_request writes[$];
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 300;
      env.mem[slice].latency_max = 600;
    end
    for (int unsigned index = 0; index < 48; index++) begin
      line_addr_t line = env.line_in(index % NUM_SLICES, 100 + index, 0);
      lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 20, 0);
      env.port[index%NUM_PORTS].send(request);
      writes.push_back(request);
    end
    env.wait_cycles(80);
    env.regs.flush_all(invalidate);
    env.wait_ports_idle();
    void'(env.model.compare_memory());
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 20;
      env.mem[slice].latency_max = 60;
    end
    if (invalidate) begin
      for (int unsigned index = 0; index < 8; index++)
      read_expect(index, writes[index].line(), 1'b0, "line after invalidate-all");
    end
  endtask

  // Clean by address and invalidate by partition
  task maint_scopes();
    lgn_tb_request request;
    bit slverr;
    line_addr_t line = env.line_in(4, 120, 0);
    write(0, line, 3, request);
    write(1, env.line_in(6, 121, 0), 2, request);
    env.regs.maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, lgn_env::addr_of(line, 17), 100_000,
                         slverr);
    if (slverr) fail("clean by address refused");
    for (int index = 0; index < 64; index++) begin
      if (env.image.read_byte(
              lgn_env::addr_of(line, index)
          ) != env.model.expected_byte(
              lgn_env::addr_of(line, index)
          )) begin
        fail("memory does not hold the line after clean by address");
        break;
      end
    end
    read_expect(2, line, 1'b1, "line after clean by address");
    env.regs.maintenance(MT_OP_INVAL, MT_SCOPE_PART, 3, '0, 400_000, slverr);
    if (slverr) fail("invalidate by partition refused");
    read_expect(3, line, 1'b0, "partition 3 line after invalidate by partition", 3);
    read_expect(4, env.line_in(6, 121, 0), 1'b1, "partition 2 line after invalidate of 3", 2);
    env.flush_at_end = 1;
  endtask
  // SAME LINE FROM ONE PORT IN BOTH CLASSES
  // A read and a write of one missing line leave one port back to back, in both orders,
  // in a set of dirty lines so that every miss also writes a victim back
  task read_write_one_port();
    line_addr_t lines[$];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      fill_set_dirty(slice, 90, 0, 0);
      lines_of_set(slice, 90, 0, NUM_WAYS, lines);
    end
    for (int unsigned round = 0; round < 6 && lgn_report::failures == 0; round++) begin
      lgn_tb_request requests[$];
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        line_addr_t line = env.line_in(slice, 90, 50 + round);
        int unsigned port_index = (slice + round) % NUM_PORTS;
        lgn_tb_request read_request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
        lgn_tb_request write_request;
        if (round % 2 == 0)
          write_request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        else write_request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8 * slice), 5, 0);
        if (round < 3) begin
          env.port[port_index].send(read_request);
          env.port[port_index].send(write_request);
        end else begin
          env.port[port_index].send(write_request);
          env.port[port_index].send(read_request);
        end
        requests.push_back(read_request);
        requests.push_back(write_request);
        lines.push_back(line);
      end
      env.wait_ports_idle();
      foreach (requests[index]) begin
        if (requests[index].dropped)
          fail($sformatf("round %0d: %s got no response", round, requests[index].describe()));
      end
    end
    read_back(lines);
  endtask

  // TAG PIPELINE MODEL CASES
  // TP-1: one port reads a missing line twice. The interface lets the two responses
  // return in either order, so only their data and the order seen are reported.
  task tp_read_twice();
    int unsigned second_first = 0;
    for (int unsigned round = 0; round < 16 && lgn_report::failures == 0; round++) begin
      line_addr_t line = env.line_in(round % NUM_SLICES, 130 + round, 0);
      lgn_tb_request first = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      lgn_tb_request second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[1].send(first);
      env.port[1].send(second);
      env.wait_ports_idle();
      if (second.done_cycle < first.done_cycle) second_first++;
    end
    lgn_report::info($sformatf("second read answered first in %0d of 16 rounds", second_first));
  endtask

  function bit same_line(const ref byte unsigned left[64], const ref byte unsigned right[64]);
    for (int index = 0; index < 64; index++) if (left[index] != right[index]) return 1'b0;
    return 1'b1;
  endfunction

  // TP-2: a full-line write of one port and two reads of another port meet on one line.
  // The reads are performed in acceptance order, so once the first read returns the
  // written data the second must return it too.
  task tp_write_reads();
    int unsigned newer_first = 0;
    for (int unsigned round = 0; round < 32 && lgn_report::failures == 0; round++) begin
      line_addr_t line = env.line_in(round % NUM_SLICES, 150 + round, 0);
      lgn_tb_request setup;
      lgn_tb_request write_request;
      lgn_tb_request first;
      lgn_tb_request second;
      if (round % 2 == 1) write(0, line, 0, setup);
      write_request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
      first = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      second = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[0].send(write_request);
      env.wait_cycles(round % 8);
      env.port[1].send(first);
      env.port[1].send(second);
      env.wait_ports_idle();
      if (first.rtype != RSP_DATA || second.rtype != RSP_DATA) continue;
      if (same_line(first.rdata, write_request.data)) newer_first++;
      if (same_line(
              first.rdata, write_request.data
          ) && !same_line(
              second.rdata, write_request.data
          ))
        fail($sformatf(
             "round %0d: first read of line %h saw the write, the second did not", round, line));
    end
    lgn_report::info($sformatf("first read saw the write in %0d of 32 rounds", newer_first));
    if (newer_first == 0) fail("no first read saw the write, the case was not reached");
  endtask

  // TP-3: one port writes a line in full twice while that line's write-back is held in
  // memory. Both writes wait for the B, and the second must land last.
  task tp_victim_writes();
    int unsigned rounds_done = 0;
    for (int unsigned round = 0; round < 4 && lgn_report::failures == 0; round++) begin
      int unsigned set = 170 + round;
      line_addr_t victim;
      lgn_tb_request miss;
      lgn_tb_request older;
      lgn_tb_request younger;
      lgn_tb_request check;
      int unsigned writes_before;
      longint start;
      fill_set_dirty(0, set, 0, 0);
      env.mem[0].w_ready_percent = 0;
      writes_before = env.mem[0].writes;
      miss = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, set, 40)), 63, 0);
      env.port[1].send(miss);
      start = env.cycle;
      while (env.mem[0].writes == writes_before && env.cycle - start < 2000) env.wait_cycles(1);
      if (env.mem[0].writes == writes_before) begin
        fail($sformatf("round %0d: a miss into 16 dirty lines caused no write-back", round));
        env.mem[0].w_ready_percent = 100;
        return;
      end
      victim  = env.mem[0].last_aw_line;
      older   = lgn_tb_request::make_write(lgn_env::addr_of(victim), 63, 0);
      younger = lgn_tb_request::make_write(lgn_env::addr_of(victim), 63, 0);
      if (round % 2 == 1) begin
        older   = lgn_tb_request::make_write(lgn_env::addr_of(victim, 16), 15, 0);
        younger = lgn_tb_request::make_write(lgn_env::addr_of(victim, 16), 15, 0);
      end
      env.port[0].send(older);
      env.port[0].send(younger);
      env.wait_cycles(100);
      if (older.done || younger.done)
        fail($sformatf(
             "round %0d: a write to line %h finished before its write-back's B", round, victim));
      env.mem[0].w_ready_percent = 100;
      env.wait_ports_idle();
      read(2, victim, 0, check);
      for (int index = 16; index < 32; index++) begin
        if (check.rtype == RSP_DATA && check.rdata[index] != younger.data[index]) begin
          fail($sformatf("round %0d: line %h byte %0d holds the older write", round, victim, index
               ));
          break;
        end
      end
      rounds_done++;
    end
    lgn_report::info($sformatf(
                     "%0d rounds, %0d ACKs of one port and line out of order",
                     rounds_done,
                     env.model.reordered_acks
                     ));
  endtask
endclass
