// Bursts of error events, error records, interrupts and refused register writes
class lgn_test_errors extends lgn_test_checked;
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef lgn_axi_memory::error_event_t memory_event_t;

  // An event the bench expects in a record. The key orders events as the record must: by
  // cycle, then by slice for events of one cycle.
  typedef struct {
    longint key;
    int unsigned code;
    longint info;
    int unsigned slice;
    longint cycle;
  } logged_t;

  int unsigned events_before[NUM_SLICES];  // memory events logged before the record was cleared

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "err_bresp_clean": set_budget(80, 3, 20_000);
      "err_rresp_slices": set_budget(60, 0, 8_000);
      "err_rresp_waiters": set_budget(200, 0, 12_000);
      "err_stray_run": set_budget(20, 0, 8_000);
      "err_req_burst": set_budget(60, 0, 8_000);
      "err_req_owed_ports": set_budget(150, 0, 30_000);
      "err_rsv_timeouts": set_budget(150, 0, RSV_TIMEOUT + 20_000);
      "err_count_saturation": set_budget(0, 0, 400_000);
      "err_clear_same_cycle": set_budget(0, 0, 60_000);
      "err_irq_masking": set_budget(20, 1, 4_000);
      "err_reg_refused_kept": set_budget(40, 2, 4_000);
      "err_ce_slices": set_budget(80, 0, 4_000);
      default: ;
    endcase
    env.wait_ready();
    env.regs.clear_all_records();
    env.regs.irq_clear(32'hF);
    mark_events();
    case (variant)
      "err_bresp_clean": bresp_clean();
      "err_rresp_slices": rresp_slices();
      "err_rresp_waiters": rresp_waiters();
      "err_stray_run": stray_run();
      "err_req_burst": req_burst();
      "err_req_owed_ports": req_owed_ports();
      "err_rsv_timeouts": rsv_timeouts();
      "err_count_saturation": count_saturation();
      "err_clear_same_cycle": clear_same_cycle();
      "err_irq_masking": irq_masking();
      "err_reg_refused_kept": reg_refused_kept();
      "err_ce_slices": ce_slices();
      default: fail($sformatf("unknown error test %s", variant));
    endcase
  endtask

  // EXPECTED EVENTS
  function void mark_events();
    foreach (env.mem[slice]) events_before[slice] = env.mem[slice].error_events.size();
  endfunction

  // Memory events of one slice since the last mark
  function void memory_events(int unsigned slice, ref logged_t list[$]);
    for (
        int index = events_before[slice]; index < env.mem[slice].error_events.size(); index++
    ) begin
      memory_event_t entry = env.mem[slice].error_events[index];
      logged_t expected;
      expected.key   = entry.cycle;
      expected.code  = int'(entry.code);
      expected.info  = entry.info;
      expected.slice = slice;
      expected.cycle = entry.cycle;
      list.push_back(expected);
    end
  endfunction

  function void add_request_event(lgn_tb_request request, lgn_err_code_e code,
                                  ref logged_t list[$]);
    logged_t expected;
    int unsigned port = request.port;
    expected.cycle = env.port[port].last_transfer_cycle.exists(request.serial) ?
        env.port[port].last_transfer_cycle[request.serial] : request.accept_cycle;
    expected.key = request.accept_cycle * NUM_SLICES + request.slice();
    expected.code = int'(code);
    expected.info = longint'(request.addr);
    expected.slice = request.slice();
    list.push_back(expected);
  endfunction

  static function longint last_cycle(logged_t list[$]);
    longint latest = 0;
    foreach (list[index]) if (list[index].cycle > latest) latest = list[index].cycle;
    return latest;
  endfunction

  // RECORD CHECKS
  // Read a record with the setup phase of its status read in cycle due at the earliest
  task read_record_words(int unsigned which, int unsigned slice, longint due, output data_t status,
                         output data_t low, output data_t high, output longint late);
    addr_t base = lgn_reg_helper::record_base(which, slice);
    while (env.cycle < due - 1) env.wait_cycles(1);
    late = env.cycle + 1 - due;
    env.regs.read_checked(base, status);
    env.regs.read_checked(base + 4, low);
    env.regs.read_checked(base + 8, high);
  endtask

  // The record holds exactly the listed events: count, overflow, and a first event that is
  // one of those with the smallest key
  function void compare_record(string what, data_t status, data_t low, data_t high,
                               logged_t list[$], bit check_slice = 1'b0);
    int unsigned count = list.size();
    int unsigned wanted = (count > 32'hFFFF) ? 32'hFFFF : count;
    longint first_key;
    bit matched = 0;
    logic [51:0] info = {high[19:0], low};
    if (count == 0) begin
      if (status != 0 || low != 0 || high != 0)
        fail($sformatf("%s: record should be empty, status %h info %h_%h", what, status, high, low
             ));
      return;
    end
    if (!status[31]) begin
      fail($sformatf("%s: record not valid after %0d events, status %h", what, count, status));
      return;
    end
    if (status[15:0] != wanted[15:0])
      fail($sformatf("%s: count %0d, expected %0d", what, status[15:0], wanted));
    if (status[30] != (count > 1))
      fail($sformatf("%s: overflow %0b after %0d events", what, status[30], count));
    first_key = list[0].key;
    foreach (list[index]) if (list[index].key < first_key) first_key = list[index].key;
    foreach (list[index]) begin
      if (list[index].key != first_key) continue;
      if (int'(status[28:24]) == list[index].code && info == 52'(list[index].info) &&
          (!check_slice || int'(high[26:24]) == list[index].slice))
        matched = 1'b1;
    end
    if (!matched) begin
      fail($sformatf(
           "%s: first event code %0d info %h slice %0d is not an event of the first cycle",
           what,
           status[28:24],
           info,
           high[26:24]
           ));
      foreach (list[index])
      if (list[index].key == first_key)
        lgn_report::info($sformatf(
                         "%s: first cycle %0d had code %0d info %h slice %0d",
                         what,
                         list[index].cycle,
                         list[index].code,
                         list[index].info,
                         list[index].slice
                         ));
    end
  endfunction

  task check_record_timed(int unsigned which, int unsigned slice, logged_t list[$], string what,
                          bit check_slice = 1'b0);
    data_t  status;
    data_t  low;
    data_t  high;
    longint late;
    longint due = (list.size() == 0) ? env.cycle : last_cycle(list) + 16;
    read_record_words(which, slice, due, status, low, high, late);
    if (list.size() != 0)
      lgn_report::info(
          $sformatf("%s: %0d events, read %0d cycles after the last", what, list.size(), 16 + late
          ));
    compare_record(what, status, low, high, list, check_slice);
  endtask

  // The uncorrectable record of every slice against the memory events since the mark, each
  // read 16 cycles after its own last event, latest slice first when they fall together
  task check_memory_records(string what);
    logged_t lists[NUM_SLICES][$];
    bit checked[NUM_SLICES];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) memory_events(slice, lists[slice]);
    for (int unsigned round = 0; round < NUM_SLICES; round++) begin
      int chosen = -1;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (checked[slice]) continue;
        if (chosen < 0 || last_cycle(lists[slice]) < last_cycle(lists[chosen])) chosen = slice;
      end
      checked[chosen] = 1'b1;
      check_record_timed(2, chosen, lists[chosen], $sformatf(
                         "%s, uncorrectable record of slice %0d", what, chosen));
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      env.regs.check_record(1, slice, $sformatf("%s, correctable record of slice %0d", what, slice),
                            -1, 0);
  endtask

  // Wait for the given number of events in each slice and read each record once 16 cycles
  // have passed since its own last event. Records that fall due together are read one after
  // the other, so the later ones are read a few cycles late.
  task watch_memory_records(int unsigned counts[NUM_SLICES], string what, longint limit = 20_000);
    bit checked[NUM_SLICES];
    int unsigned remaining = 0;
    longint start = env.cycle;
    foreach (counts[slice]) if (counts[slice] != 0) remaining++;
    while (remaining != 0) begin
      int chosen = -1;
      logged_t list[$];
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (checked[slice] || counts[slice] == 0) continue;
        if (env.mem[slice].error_events.size() < events_before[slice] + counts[slice]) continue;
        if (chosen < 0 || env.mem[slice].error_events[$].cycle <
            env.mem[chosen].error_events[$].cycle)
          chosen = slice;
      end
      if (chosen < 0) begin
        env.wait_cycles(1);
        if (env.cycle - start > limit) begin
          foreach (counts[slice])
          if (!checked[slice] && counts[slice] != 0)
            fail($sformatf(
                 "%s: slice %0d logged %0d of %0d memory events in %0d cycles",
                 what,
                 slice,
                 env.mem[slice].error_events.size() - events_before[slice],
                 counts[slice],
                 limit
                 ));
          return;
        end
        continue;
      end
      memory_events(chosen, list);
      check_record_timed(2, chosen, list, $sformatf(
                         "%s, uncorrectable record of slice %0d", what, chosen));
      checked[chosen] = 1'b1;
      remaining--;
    end
  endtask

  // Wait until every request has made its last transfer
  task wait_transferred(lgn_tb_request requests[$]);
    foreach (requests[index]) begin
      while (!env.port[requests[index].port].last_transfer_cycle.exists(requests[index].serial))
          env.wait_cycles(1);
    end
  endtask

  task clear_memory_records();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) env.regs.clear_record(2, slice);
    env.regs.irq_clear(32'h4);
    mark_events();
  endtask

  task wait_memory_events(int unsigned slice, int unsigned count, string what);
    longint start = env.cycle;
    while (env.mem[slice].error_events.size() < events_before[slice] + count) begin
      env.wait_cycles(1);
      if (env.cycle - start > 4000) begin
        fail($sformatf(
             "%s: slice %0d took %0d of %0d events in 4000 cycles",
             what,
             slice,
             env.mem[slice].error_events.size() - events_before[slice],
             count
             ));
        return;
      end
    end
  endtask

  function int unsigned total_retries();
    int unsigned total = 0;
    foreach (env.port[index]) total += env.port[index].retried;
    return total;
  endfunction

  // BURSTS OF MEMORY ERRORS
  // A clean of every line writes back 20 dirty lines in each of three slices, and memory
  // answers every write-back with an error. B is held until the write-backs stop queueing,
  // so the failed B's come back to back and in the same cycles in the three slices.
  task bresp_clean();
    int unsigned slices[3] = '{1, 4, 6};
    line_addr_t dirty[NUM_SLICES][$];
    lgn_tb_request requests[$];
    int unsigned writes_before[NUM_SLICES];
    int unsigned counts[NUM_SLICES] = '{default: 0};
    bit done = 0;
    bit slverr;
    data_t irq;

    foreach (slices[index]) begin
      for (int unsigned k = 0; k < 20; k++) begin
        line_addr_t line = env.line_in(slices[index], 100 + 3 * k, 0);
        lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, k % 4);
        env.port[(index*20+k)%NUM_PORTS].send(request);
        requests.push_back(request);
        dirty[slices[index]].push_back(line);
      end
    end
    foreach (requests[index]) expect_response(requests[index], RSP_ACK, "write of a dirty line");
    env.drain();
    mark_events();
    foreach (env.mem[slice]) writes_before[slice] = env.mem[slice].writes;
    foreach (slices[index]) env.mem[slices[index]].bresp_error_percent = 100;

    foreach (slices[index]) counts[slices[index]] = dirty[slices[index]].size();
    fork
      watch_memory_records(counts, "during the clean", env.regs.maint_limit());
      begin
        env.regs.maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, env.regs.maint_limit(), slverr);
        if (slverr) fail("clean of every line refused");
        done = 1'b1;
      end
      while (!done) begin
        int unsigned queued = 0;
        int unsigned calm = 0;
        foreach (slices[index]) env.mem[slices[index]].b_valid_percent = 0;
        while (calm < 64 && !done) begin
          int unsigned now = 0;
          env.wait_cycles(1);
          foreach (slices[index]) now += env.mem[slices[index]].b_queue.size();
          calm   = (now == queued) ? calm + 1 : 0;
          queued = now;
        end
        foreach (slices[index]) env.mem[slices[index]].b_valid_percent = 100;
        while (!done && queued != 0) begin
          env.wait_cycles(1);
          queued = 0;
          foreach (slices[index]) queued += env.mem[slices[index]].b_queue.size();
        end
      end
    join
    foreach (slices[index]) env.mem[slices[index]].bresp_error_percent = 0;

    // Every dirty line written back once, and each write-back is one event
    foreach (slices[index]) begin
      int unsigned slice = slices[index];
      foreach (dirty[slice][position]) expect_writes(dirty[slice][position], 1, "dirty line");
      if (env.mem[slice].writes - writes_before[slice] != dirty[slice].size())
        fail($sformatf(
             "slice %0d: %0d write-backs for %0d dirty lines",
             slice,
             env.mem[slice].writes - writes_before[slice],
             dirty[slice].size()
             ));
    end
    check_memory_records("after the failed write-backs");
    env.regs.irq_status(irq);
    if (irq[3:0] != 4'hC)
      fail($sformatf("IRQ_STATUS %h after a clean with failed write-backs", irq));

    // A failed write-back leaves the line clean, so a second clean writes nothing
    foreach (env.mem[slice]) writes_before[slice] = env.mem[slice].writes;
    env.regs.flush_all(1'b0);
    foreach (env.mem[slice])
      if (env.mem[slice].writes != writes_before[slice])
        fail($sformatf(
             "slice %0d: a second clean wrote back %0d lines",
             slice,
             env.mem[slice].writes - writes_before[slice]
             ));
    check_memory_records("after the second clean");
  endtask

  // Six failed fills in each of four slices, held until all are due and then released in
  // one cycle: reads and partial writes, each answered with ERROR and logged once
  task rresp_slices();
    int unsigned slices[4] = '{0, 3, 5, 7};
    lgn_tb_request requests[$];
    line_addr_t lines[$];
    int unsigned reads_before[NUM_SLICES];
    int unsigned counts[NUM_SLICES] = '{default: 0};
    longint start;

    foreach (env.mem[slice]) reads_before[slice] = env.mem[slice].reads;
    foreach (slices[index]) begin
      env.mem[slices[index]].hold_reads = 1;
      env.mem[slices[index]].interleave = 0;
      env.mem[slices[index]].error_next_reads = 6;
    end
    foreach (slices[index]) begin
      for (int unsigned k = 0; k < 6; k++) begin
        line_addr_t line = env.line_in(slices[index], 140 + 5 * k, 0);
        lgn_tb_request request;
        if (k < 4) request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
        else request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 15, 0);
        env.port[(index*6+k)%NUM_PORTS].send(request);
        requests.push_back(request);
        lines.push_back(line);
      end
    end
    start = env.cycle;
    foreach (slices[index]) begin
      while (env.mem[slices[index]].reads < reads_before[slices[index]] + 6) begin
        env.wait_cycles(1);
        if (env.cycle - start > 4000) begin
          fail($sformatf("slice %0d did not issue its six fills", slices[index]));
          break;
        end
      end
    end
    env.wait_cycles(env.mem[0].latency_max + 8);
    foreach (slices[index]) counts[slices[index]] = 6;
    foreach (slices[index]) env.mem[slices[index]].hold_reads = 0;
    fork
      watch_memory_records(counts, "failed fills");
      foreach (requests[index])
      expect_response(requests[index], RSP_ERROR, "request whose fill failed");
    join
    foreach (slices[index]) env.mem[slices[index]].interleave = 1;
    check_memory_records("after the failed fills");

    // No line was installed, and each is fetched again by a later read
    foreach (slices[index])
      expect_counter(slices[index], CNT_OCC, 0, 0, "occupancy after failed fills");
    foreach (lines[index]) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(lines[index]), 63, 0);
      env.port[index%NUM_PORTS].send(request);
      requests.push_back(request);
    end
    env.wait_ports_idle();
    for (int index = 24; index < requests.size(); index++)
      expect_response(requests[index], RSP_DATA, "read of a line whose fill failed");
    foreach (slices[index])
      expect_counter(slices[index], CNT_OCC, 0, 6, "occupancy after the reads");
    foreach (slices[index])
      if (env.mem[slices[index]].reads != reads_before[slices[index]] + 12)
        fail($sformatf(
             "slice %0d: %0d fills, expected 12",
             slices[index],
             env.mem[slices[index]].reads - reads_before[slices[index]]
             ));
  endtask

  // Misses to 80 lines of one slice with every fill held: the slice admits
  // NUM_TRK - CLASS_RESERVE - MAINT_RESERVE of them and retries the rest
  task full_load(int unsigned slice, int unsigned set_base, output int unsigned admitted);
    lgn_tb_request requests[$];
    env.mem[slice].hold_reads = 1;
    for (int unsigned index = 0; index < 80; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(slice, set_base + index, 1)), 63, 0
      );
      env.port[index%NUM_PORTS].send(request);
      requests.push_back(request);
    end
    env.wait_cycles(2000);
    admitted = 0;
    foreach (requests[index])
      if (requests[index].accept_cycle >= 0 && requests[index].retries == 0) admitted++;
    env.mem[slice].hold_reads = 0;
    foreach (requests[index]) expect_response(requests[index], RSP_DATA, "read of the full load");
  endtask

  // A failed fill with six requests waiting on its line: only the request that made the
  // fill gets ERROR, the others are looked up again after it, and the slice still takes a
  // full load afterwards
  task rresp_waiters();
    int unsigned slice = 3;
    line_addr_t line = env.line_in(slice, 60, 0);
    lgn_tb_request first;
    lgn_tb_request waiters[$];
    int unsigned fresh;
    int unsigned after;
    int unsigned expected_load = NUM_TRK - CLASS_RESERVE - MAINT_RESERVE;
    int unsigned counts[NUM_SLICES] = '{default: 0};
    longint start;

    full_load(6, 300, fresh);
    if (fresh != expected_load)
      fail($sformatf("slice 6 admitted %0d held misses, expected %0d", fresh, expected_load));
    mark_events();

    env.mem[slice].hold_reads = 1;
    env.mem[slice].error_next_reads = 1;
    first = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(first);
    start = env.cycle;
    while (env.mem[slice].reads_of(line) == 0 && env.cycle - start < 2000) env.wait_cycles(1);
    if (env.mem[slice].reads_of(line) == 0) fail("the first read of the line made no fill");
    waiters.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    waiters.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line, 40), 10, 0));
    waiters.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line, 4), 3, 1));
    waiters.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 2));
    waiters.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 0), 7, 0));
    waiters.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 48), 7, 0));
    foreach (waiters[index]) env.port[index+1].send(waiters[index]);
    env.wait_cycles(300);
    counts[slice] = 1;
    env.mem[slice].hold_reads = 0;

    fork
      watch_memory_records(counts, "failed fill with waiters");
      expect_response(first, RSP_ERROR, "read whose fill failed");
    join
    foreach (waiters[index]) begin
      lgn_rsp_type_e wanted = waiters[index].is_write() ? RSP_ACK : RSP_DATA;
      expect_response(waiters[index], wanted, $sformatf(
                      "request %0d waiting on the failed fill", index));
    end
    check_memory_records("after a failed fill with waiters");
    if (env.mem[slice].reads_of(line) != 2)
      fail($sformatf(
           "line of the failed fill read %0d times, expected the failed fill and one more",
           env.mem[slice].reads_of(
               line
           )
           ));

    full_load(slice, 400, after);
    lgn_report::info(
        $sformatf(
        "held misses admitted: %0d in a fresh slice, %0d after the failed fill", fresh, after));
    if (after != fresh)
      fail($sformatf(
           "slice %0d admitted %0d held misses after the failed fill, %0d in a fresh slice",
           slice,
           after,
           fresh
           ));
  endtask

  // Runs of stray R beats and B's queued in one cycle in five slices, R and B in the same
  // cycles; then stray beats in the same cycles as failed fills
  task stray_run();
    int unsigned slices[4] = '{1, 2, 5, 7};
    int unsigned id;
    lgn_tb_request requests[$];
    int unsigned reads_before[NUM_SLICES];
    int unsigned counts[NUM_SLICES] = '{default: 0};

    foreach (slices[index]) begin
      for (int unsigned burst = 0; burst < 5; burst++) begin
        id = env.mem[slices[index]].quiet_id();
        env.mem[slices[index]].stray_read(id, 2);
      end
      for (int unsigned response = 0; response < 6; response++) begin
        id = env.mem[slices[index]].quiet_id();
        env.mem[slices[index]].stray_write_response(id);
      end
    end
    for (int unsigned response = 0; response < 4; response++) begin
      id = env.mem[0].quiet_id();
      env.mem[0].stray_write_response(id);
    end
    foreach (slices[index]) counts[slices[index]] = 16;
    counts[0] = 4;
    watch_memory_records(counts, "stray runs");
    check_memory_records("after the stray runs");
    expect_irq_status(32'h4, 32'hF, "interrupt status after the stray runs");

    // Failed fills of slices 2 and 5 released together with stray beats of both slices
    clear_memory_records();
    foreach (env.mem[slice]) reads_before[slice] = env.mem[slice].reads;
    for (int unsigned index = 0; index < 2; index++) begin
      int unsigned slice = (index == 0) ? 2 : 5;
      env.mem[slice].hold_reads = 1;
      env.mem[slice].error_next_reads = 4;
      for (int unsigned k = 0; k < 4; k++) begin
        lgn_tb_request request = lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(slice, 150 + 7 * k, 0)), 63, 0
        );
        env.port[index*4+k].send(request);
        requests.push_back(request);
      end
    end
    while (env.mem[2].reads < reads_before[2] + 4 || env.mem[5].reads < reads_before[5] + 4)
      env.wait_cycles(1);
    env.wait_cycles(env.mem[2].latency_max + 8);
    for (int unsigned index = 0; index < 2; index++) begin
      int unsigned slice = (index == 0) ? 2 : 5;
      for (int unsigned response = 0; response < 3; response++) begin
        id = env.mem[slice].quiet_id();
        env.mem[slice].stray_write_response(id);
      end
      id = env.mem[slice].quiet_id();
      env.mem[slice].stray_read(id, 2);
      env.mem[slice].hold_reads = 0;
    end
    counts = '{default: 0};
    counts[2] = 9;
    counts[5] = 9;
    fork
      watch_memory_records(counts, "failed fills among stray beats");
      foreach (requests[index])
      expect_response(requests[index], RSP_ERROR, "read whose fill failed");
    join
    check_memory_records("after failed fills among stray beats");
  endtask

  // Eight lines in every slice with one flipped data bit each, read from every port at
  // once: every read of a flipped beat is one correctable event in its slice's record. The
  // cycle of the array read is not visible, so any of the slice's events may be first, and
  // the record is read 16 cycles after the last DATA response.
  task ce_slices();
    lgn_tb_request writes[$];
    lgn_tb_request reads[$];
    logged_t lists[NUM_SLICES][$];
    int unsigned order[NUM_SLICES];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        lgn_tb_request request = lgn_tb_request::make_write(
            lgn_env::addr_of(env.line_in(slice, 220 + 2 * k, 0)), 63, 0
        );
        env.port[(slice+k)%NUM_PORTS].send(request);
        writes.push_back(request);
      end
    end
    foreach (writes[index]) expect_response(writes[index], RSP_ACK, "write of a line");
    env.drain();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        logged_t expected;
        int unsigned set = 220 + 2 * k;
        flip_data(slice, set, 0, k % 2, k % 4, 3 + 7 * k);
        expected.cycle = 0;
        expected.key   = 0;
        expected.code  = int'(ERR_DATA_CE);
        expected.info  = data_info(set, 0, k % 2, k % 4);
        expected.slice = slice;
        lists[slice].push_back(expected);
      end
    end
    env.wait_cycles(2);
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        lgn_tb_request request = lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(slice, 220 + 2 * k, 0)), 63, 0
        );
        env.port[(slice+k)%NUM_PORTS].send(request);
        reads.push_back(request);
      end
    end
    foreach (reads[index])
      expect_response(reads[index], RSP_DATA, "read of a line with a flipped bit");
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      longint last = 0;
      foreach (reads[index])
      if (reads[index].slice() == slice && reads[index].done_cycle > last)
        last = reads[index].done_cycle;
      foreach (lists[slice][index]) lists[slice][index].cycle = last;
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      check_record_timed(1, slice, lists[slice], $sformatf("correctable record of slice %0d", slice
                         ));
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      env.regs.check_record(2, slice, $sformatf("uncorrectable record of slice %0d", slice), -1, 0);
    expect_irq_status(32'h2, 32'hF, "interrupt status after the correctable errors");

    // Corrected in place, so a second read of every line logs nothing more
    foreach (reads[index]) begin
      lgn_tb_request request = lgn_tb_request::make_read(reads[index].addr, 63, 0);
      env.port[index%NUM_PORTS].send(request);
      writes.push_back(request);
    end
    foreach (writes[index]) wait_done(writes[index]);
    settle();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      env.regs.check_record(1, slice, $sformatf(
                            "correctable record of slice %0d after a second read", slice),
                            int'(ERR_DATA_CE), 8);
  endtask

  // REQUEST ERRORS
  // kind 0 opcode, 1 crossing, 2 partition, 3 credited without a reservation; every
  // request is a single transfer unless two_beats is set
  function lgn_tb_request illegal(int unsigned kind, line_addr_t line, int unsigned serial,
                                  bit two_beats = 1'b0);
    lgn_tb_request request;
    case (kind)
      0: begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line, 8), 7, 0);
        request.opcode = 4'(3 + serial % 13);
      end
      1: begin
        if (two_beats) request = lgn_tb_request::make_write(lgn_env::addr_of(line, 30), 40, 0);
        else request = lgn_tb_request::make_read(lgn_env::addr_of(line, 60), 10, 0);
      end
      2: begin
        if (two_beats)
          request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 16 + serial % 200);
        else request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 16 + serial % 200);
      end
      default: begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, serial % 16);
        request.force_credited = 1;
      end
    endcase
    request.expect_error = 1'b1;
    return request;
  endfunction

  static function lgn_err_code_e illegal_code(int unsigned kind);
    lgn_err_code_e codes[4] = '{ERR_REQ_OPCODE, ERR_REQ_CROSS, ERR_REQ_PART, ERR_REQ_CREDIT};
    return codes[kind];
  endfunction

  task req_burst();
    lgn_tb_request requests[$];
    lgn_tb_request legal[$];
    int unsigned kinds[$];
    logged_t list[$];

    // Every port to a slice of its own in one cycle, four kinds
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      int unsigned slice = (port * 5 + 3) % NUM_SLICES;
      requests.push_back(illegal(port % 4, env.line_in(slice, 30 + port, 0), port));
      kinds.push_back(port % 4);
    end
    foreach (requests[port]) env.port[port].send(requests[port]);
    foreach (requests[index]) expect_response(requests[index], RSP_ERROR, "illegal request");
    foreach (requests[index]) begin
      if (requests[index].accept_cycle != requests[0].accept_cycle)
        fail("the eight illegal requests were not accepted in one cycle");
      add_request_event(requests[index], illegal_code(kinds[index]), list);
    end
    check_record_timed(0, 0, list, "request record after eight ports in one cycle", 1'b1);
    expect_irq_status(32'h1, 32'hF, "interrupt status after the request errors");

    // Every port to slice 5 in one cycle
    env.regs.clear_record(0, 0);
    requests.delete();
    kinds.delete();
    list.delete();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      requests.push_back(illegal((port + 1) % 4, env.line_in(5, 40 + port, 0), port));
      kinds.push_back((port + 1) % 4);
    end
    foreach (requests[port]) env.port[port].send(requests[port]);
    foreach (requests[index]) expect_response(requests[index], RSP_ERROR, "illegal request");
    foreach (requests[index]) add_request_event(requests[index], illegal_code(kinds[index]), list);
    check_record_timed(0, 0, list, "request record after eight ports to one slice", 1'b1);

    // Sixteen illegal requests a port back to back, two-transfer writes among them, with a
    // legal read after every fourth. The first two cycles of acceptance may hold the first
    // event, because a two-transfer request can be logged at either transfer.
    env.regs.clear_record(0, 0);
    requests.delete();
    kinds.delete();
    list.delete();
    for (int unsigned count = 0; count < 16; count++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        int unsigned kind = (count + port) % 4;
        int unsigned slice = (count * 3 + port) % NUM_SLICES;
        lgn_tb_request request = illegal(
            kind, env.line_in(slice, 60 + count, port), count, (count + port) % 3 == 0
        );
        env.port[port].send(request);
        requests.push_back(request);
        kinds.push_back(kind);
        if (count % 4 == 3) begin
          lgn_tb_request read = lgn_tb_request::make_read(
              lgn_env::addr_of(env.line_in(slice, 90 + count, port)), 63, port % 16
          );
          env.port[port].send(read);
          legal.push_back(read);
        end
      end
    end
    wait_transferred(requests);
    foreach (requests[index]) begin
      add_request_event(requests[index], illegal_code(kinds[index]), list);
      list[index].key = list[index].key / NUM_SLICES;
    end
    begin
      longint earliest = list[0].key;
      foreach (list[index]) if (list[index].key < earliest) earliest = list[index].key;
      foreach (list[index]) if (list[index].key <= earliest + 1) list[index].key = earliest;
    end
    check_record_timed(0, 0, list, "request record after sixteen illegal requests a port");
    foreach (requests[index]) expect_response(requests[index], RSP_ERROR, "illegal request");
    foreach (legal[index]) expect_response(legal[index], RSP_DATA, "legal read among illegal ones");
    // Eight request errors and a refused register write in the same cycles. Which of them
    // reaches the shared record first is not visible from outside, so any may be captured.
    env.regs.clear_record(0, 0);
    requests.delete();
    kinds.delete();
    list.delete();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      requests.push_back(illegal(port % 4, env.line_in(port, 70 + port, 0), port));
      kinds.push_back(port % 4);
    end
    fork
      foreach (requests[port]) env.port[port].send(requests[port]);
      begin
        bit slverr;
        logged_t expected;
        env.regs.write(lgn_reg_helper::part_register(7, REG_PART_WAYMASK), 32'h0, slverr);
        if (!slverr) fail("empty way mask written without PSLVERR");
        expected.cycle = env.apb.done_cycle;
        expected.key   = 0;
        expected.code  = int'(ERR_REG_REFUSED);
        expected.info  = longint'(lgn_reg_helper::part_register(7, REG_PART_WAYMASK));
        expected.slice = 0;
        list.push_back(expected);
      end
    join
    wait_transferred(requests);
    foreach (requests[index]) begin
      add_request_event(requests[index], illegal_code(kinds[index]), list);
      list[list.size()-1].key = 0;
    end
    check_record_timed(0, 0, list, "request record after request errors and a refused write");
    foreach (requests[index]) expect_response(requests[index], RSP_ERROR, "illegal request");
    read_expect(0, env.line_in(3, 90, 0), 1'b0, "read after the bursts");
  endtask

  // Fill slice 2 with held reads from the given ports until one of them is retried
  task fill_slice(int unsigned slice, int unsigned ports, int unsigned set_base,
                  ref lgn_tb_request flood[$]);
    longint start = env.cycle;
    int unsigned first = flood.size();
    bit retried = 0;
    env.mem[slice].hold_reads = 1;
    for (int unsigned index = 0; index < 84; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(slice, set_base + index / 4, index % 4)), 63, 0
      );
      env.port[index%ports].send(request);
      flood.push_back(request);
    end
    while (!retried) begin
      env.wait_cycles(1);
      for (int index = first; index < flood.size(); index++)
      if (flood[index].retries != 0) retried = 1'b1;
      if (env.cycle - start > 4000) begin
        fail($sformatf("84 held reads to slice %0d drew no RETRY", slice));
        return;
      end
    end
  endtask

  // Three ports drive their owed counts for one slice past 256 in the same cycles
  task req_owed_ports();
    lgn_tb_request flood[$];
    lgn_tb_request sent[$];
    logged_t list[$];
    int unsigned saturated[NUM_PORTS];
    fill_slice(2, 5, 200, flood);
    env.regs.clear_record(0, 0);
    for (int unsigned port = 5; port < NUM_PORTS; port++) begin
      env.port[port].ignore_grants   = 1;
      env.port[port].hold_while_owed = 0;
    end
    for (int unsigned index = 0; index < OWED_MAX + 2; index++) begin
      for (int unsigned port = 5; port < NUM_PORTS; port++) begin
        lgn_tb_request request = lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(2, 300 + index / 8, (index % 8) * 3 + port - 5)), 63, 0
        );
        request.check = 0;
        env.port[port].send(request);
        sent.push_back(request);
      end
    end
    wait_transferred(sent);
    foreach (sent[index]) begin
      int unsigned port = sent[index].port;
      saturated[port]++;
      if (saturated[port] > OWED_MAX) begin
        logged_t expected;
        expected.cycle = sent[index].accept_cycle;
        expected.key   = 0;
        expected.code  = int'(ERR_REQ_OWED_SAT);
        expected.info  = longint'(port);
        expected.slice = 2;
        list.push_back(expected);
      end
    end
    check_record_timed(0, 0, list, "request record after three saturated owed counts", 1'b1);
    foreach (sent[index]) wait_done(sent[index]);
    for (int unsigned port = 5; port < NUM_PORTS; port++) begin
      if (env.port[port].retried != OWED_MAX + 2)
        fail($sformatf(
             "port %0d was retried %0d times, expected %0d",
             port,
             env.port[port].retried,
             OWED_MAX + 2
             ));
    end

    env.regs.check_record(0, 0, "request record after the retries were answered",
                          int'(ERR_REQ_OWED_SAT), 6);

    // Reset clears every credit and reservation
    env.mem[2].hold_reads = 0;
    env.reset_dut(4);
    env.wait_ready();
    for (int unsigned port = 5; port < NUM_PORTS; port++) env.port[port].ignore_grants = 0;
    env.regs.check_record(0, 0, "request record after reset", -1, 0);
    read_expect(5, env.line_in(2, 200, 0), 1'b0, "read after the reset");
  endtask

  // Four faulty ports are granted three reservations each in two slices and use none, so
  // 24 reservations time out within cycles of each other
  task rsv_timeouts();
    lgn_tb_request flood[$];
    lgn_tb_request faulty[$];
    logged_t list[$];
    int unsigned grants_before[NUM_PORTS];
    int unsigned granted;
    longint start;
    longint first_grant = -1;

    fill_slice(2, 4, 200, flood);
    fill_slice(5, 4, 200, flood);
    for (int unsigned port = 4; port < NUM_PORTS; port++) begin
      env.port[port].ignore_grants = 1;
      for (int unsigned index = 0; index < 6; index++) begin
        int unsigned slice = (index < 3) ? 2 : 5;
        lgn_tb_request request = lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(slice, 400 + index % 3, port)), 63, 0
        );
        request.check = 0;
        env.port[port].send(request);
        faulty.push_back(request);
      end
    end
    foreach (faulty[index]) wait_done(faulty[index]);
    foreach (faulty[index])
      if (faulty[index].rtype != RSP_RETRY)
        fail($sformatf(
             "%s: %s, expected RETRY", faulty[index].describe(), faulty[index].rtype.name()));
    env.regs.clear_record(0, 0);
    foreach (env.port[index]) grants_before[index] = env.port[index].grants;

    env.mem[2].hold_reads = 0;
    env.mem[5].hold_reads = 0;
    foreach (flood[index]) expect_response(flood[index], RSP_DATA, "held read");
    start = env.cycle;
    do begin
      granted = 0;
      for (int unsigned port = 4; port < NUM_PORTS; port++)
      granted += env.port[port].grants - grants_before[port];
      env.wait_cycles(1);
    end while (granted < 24 && env.cycle - start < 3000);
    if (granted != 24)
      fail($sformatf("the faulty ports were granted %0d credits, expected 24", granted));

    for (int unsigned port = 4; port < NUM_PORTS; port++) begin
      foreach (env.port[port].grant_cycles[slice, cls]) begin
        foreach (env.port[port].grant_cycles[slice][cls][index]) begin
          logged_t expected;
          longint  cycle = env.port[port].grant_cycles[slice][cls][index];
          expected.cycle = cycle + RSV_TIMEOUT + 2;
          expected.key   = expected.cycle * NUM_SLICES + slice;
          expected.code  = int'(ERR_REQ_RSV_TIMEOUT);
          expected.info  = longint'(port) | (longint'(cls) << 3);
          expected.slice = slice;
          list.push_back(expected);
          if (first_grant < 0 || cycle < first_grant) first_grant = cycle;
        end
      end
    end
    while (env.cycle < first_grant + RSV_TIMEOUT - 50) env.wait_cycles(1);
    env.regs.check_record(0, 0, "request record before the first time-out", -1, 0);
    check_record_timed(0, 0, list, "request record after 24 time-outs", 1'b1);
    read_expect(0, env.line_in(2, 410, 0), 1'b0, "read after the time-outs");
    for (int unsigned port = 4; port < NUM_PORTS; port++) env.port[port].ignore_grants = 0;
  endtask

  // RECORDS AND INTERRUPTS
  // Illegal requests from every port, one per port and cycle where the block takes them
  task illegal_stream(int unsigned per_port, int unsigned serial_base, ref logged_t list[$],
                      ref lgn_tb_request requests[$]);
    int unsigned first = requests.size();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned index = 0; index < per_port; index++) begin
        line_addr_t line = line_addr_t'((port + 1) * 4096 + (serial_base + index) % 64);
        lgn_tb_request request = illegal(0, line, serial_base + index);
        request.check = 0;
        env.port[port].send(request);
        requests.push_back(request);
      end
    end
    for (int index = first; index < requests.size(); index++) begin
      while (!env.port[requests[index].port].last_transfer_cycle.exists(
          requests[index].serial
      ))
      env.wait_cycles(1);
      add_request_event(requests[index], ERR_REQ_OPCODE, list);
    end
  endtask

  task expect_errors(lgn_tb_request requests[$]);
    foreach (requests[index]) begin
      wait_done(requests[index]);
      if (requests[index].rtype != RSP_ERROR)
        fail($sformatf(
             "%s: %s, expected ERROR", requests[index].describe(), requests[index].rtype.name()));
    end
  endtask

  // The request record counts 60,000 events exactly and then saturates at 0xFFFF
  task count_saturation();
    logged_t list[$];
    lgn_tb_request requests[$];
    longint start = env.cycle;
    illegal_stream(7500, 0, list, requests);
    lgn_report::info($sformatf("60000 illegal requests taken in %0d cycles", env.cycle - start));
    check_record_timed(0, 0, list, "request record after 60000 events", 1'b1);
    expect_errors(requests);
    illegal_stream(700, 7500, list, requests);
    check_record_timed(0, 0, list, "request record after 65600 events", 1'b1);
    expect_errors(requests);
    requests.delete();
    expect_irq_status(32'h1, 32'hF, "interrupt status after the saturated record");

    env.regs.clear_record(0, 0);
    env.regs.check_record(0, 0, "request record after the clear", -1, 0);
    list.delete();
    illegal_stream(1, 9000, list, requests);
    check_record_timed(0, 0, list, "request record after a clear and eight events", 1'b1);
    expect_errors(requests);
  endtask

  // A stray B swept over the cycles around a write that clears its record (or its
  // interrupt status bit). From the ports the bench cannot tell which B reaches the record
  // in the same cycle as the clear, so every outcome must be one of the two legal ones, the
  // B's that survive must be exactly those from some offset on, and that offset must lie
  // within the 16 cycles of the event path.
  localparam int SWEEP_FIRST = -22;
  localparam int SWEEP_LAST = 4;

  task clear_same_cycle();
    int unsigned slice = 4;
    addr_t base = lgn_reg_helper::record_base(2, slice);
    int survived_record[64];  // by offset of the B from the clear's access cycle, plus 32
    int survived_irq[64];
    int visible[24];  // by cycles from the B's handshake to the read's setup phase
    int first_visible = -1;
    bit slverr;

    foreach (survived_record[index]) begin
      survived_record[index] = -1;
      survived_irq[index] = -1;
    end

    // Record visibility: a read set up j cycles after the B's handshake
    for (int offset = 1; offset < 24; offset++) begin
      data_t  status;
      longint handshake;
      env.regs.clear_record(2, slice);
      mark_events();
      env.mem[slice].stray_write_response(62);
      wait_memory_events(slice, 1, "visibility probe");
      handshake = env.mem[slice].error_events[events_before[slice]].cycle;
      if (env.cycle + 1 > handshake + offset) begin
        visible[offset] = -1;
      end else begin
        while (env.cycle < handshake + offset - 1) env.wait_cycles(1);
        env.regs.read_status_word(2, slice, status);
        visible[offset] = status[31];
      end
      env.wait_cycles(24);
    end
    for (int offset = 1; offset < 24; offset++) begin
      if (visible[offset] == 1 && first_visible < 0) first_visible = offset;
      if (first_visible >= 0 && visible[offset] == 0)
        fail($sformatf(
             "record of a stray B seen by a read set up %0d cycles after it and not at %0d",
             first_visible,
             offset
             ));
    end
    lgn_report::info(
        $sformatf(
        "a stray B is first seen by a read set up %0d cycles after its handshake", first_visible));
    if (first_visible < 0 || first_visible > 16)
      fail("a stray B was not in its record 16 cycles after its handshake");

    for (int sweep = 0; sweep < 2; sweep++) begin
      for (int step = SWEEP_FIRST; step <= SWEEP_LAST; step++) begin
        data_t status;
        data_t low;
        data_t high;
        data_t irq;
        longint setup;
        longint clear_cycle;
        longint handshake;
        int offset;

        // An older event for the clear to remove
        env.regs.clear_record(2, slice);
        env.regs.irq_clear(32'h4);
        mark_events();
        env.mem[slice].stray_write_response(63);
        wait_memory_events(slice, 1, "older event");
        env.wait_cycles(24);
        setup = env.cycle + 30;
        fork
          begin
            while (env.cycle < setup - 1) env.wait_cycles(1);
            if (sweep == 0) env.regs.write(base, 32'h8000_0000, slverr);
            else env.regs.write(REG_IRQ_STATUS, 32'h4, slverr);
            clear_cycle = env.apb.done_cycle;
            if (slverr) fail("clear write answered PSLVERR");
          end
          begin
            while (env.cycle < setup + step) env.wait_cycles(1);
            env.mem[slice].stray_write_response(62);
          end
        join
        wait_memory_events(slice, 2, "swept stray B");
        env.wait_cycles(24);
        handshake = env.mem[slice].error_events[events_before[slice]+1].cycle;
        offset = int'(handshake - clear_cycle);
        if (offset < -32 || offset > 31) begin
          fail($sformatf("swept stray B %0d cycles from the clear", offset));
          continue;
        end
        if (sweep == 0) begin
          env.regs.read_checked(base, status);
          env.regs.read_checked(base + 4, low);
          env.regs.read_checked(base + 8, high);
          if (status == 0 && low == 0 && high == 0) survived_record[offset+32] = 0;
          else if (status == {1'b1, 1'b0, 1'b0, 5'(ERR_AXI_STRAY_B), 8'h0, 16'd1} && low == 62 &&
                   high == 0)
            survived_record[offset+32] = 1;
          else
            fail($sformatf(
                 "stray B %0d cycles from the clear: record status %h info %h_%h",
                 offset,
                 status,
                 high,
                 low
                 ));
        end else begin
          env.regs.irq_status(irq);
          survived_irq[offset+32] = irq[2];
          env.regs.check_record(2, slice, $sformatf(
                                "record beside an interrupt clear %0d cycles from the B", offset),
                                int'(ERR_AXI_STRAY_B), 2, 63, 1);
        end
      end
    end

    check_boundary("record clear", survived_record);
    check_boundary("interrupt status clear", survived_irq);
  endtask

  // The B's that survive the clear are those from one offset on, within the event path
  function void check_boundary(string what, int survived[64]);
    int boundary = 99;
    string pattern = "";
    for (int offset = -32; offset < 32; offset++) begin
      if (survived[offset+32] < 0) continue;
      pattern = {pattern, $sformatf(" %0d:%0d", offset, survived[offset+32])};
      if (survived[offset+32] == 1 && boundary == 99) boundary = offset;
    end
    lgn_report::info($sformatf(
                     "%s, B offset from the clear's access cycle: survived%s", what, pattern));
    for (int offset = -32; offset < 32; offset++) begin
      if (survived[offset+32] < 0) continue;
      if ((offset >= boundary) != (survived[offset+32] == 1))
        fail($sformatf(
             "%s: a stray B %0d cycles from the clear %s",
             what,
             offset,
             (survived[offset+32] == 1) ? "survived although an earlier one was cleared" :
                 "was cleared although an earlier one survived"
             ));
    end
    if (boundary < -16 || boundary > 1)
      fail($sformatf("%s: stray B's survive from %0d cycles after the clear", what, boundary));
    else
      lgn_report::info($sformatf(
                       "%s: stray B's survive from %0d cycles after the clear", what, boundary));
  endfunction

  // Enables mask the error line, each record's kind sets its own status bit, and neither a
  // record clear nor an interrupt clear touches the other
  task irq_masking();
    int unsigned slice = 1;
    int unsigned set = 50;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request request;
    data_t status;
    data_t value;
    bit slverr;

    env.regs.irq_enable(32'h0);
    env.mem[slice].stray_write_response(61);
    wait_memory_events(slice, 1, "stray B");
    settle();
    expect_irq_status(32'h4, 32'hF, "status after a stray B");
    expect_irq_error_line(1'b0, "error line with every enable clear");
    env.regs.irq_enable(32'hB);
    expect_irq_error_line(1'b0, "error line with the UE enable clear");
    env.regs.irq_enable(32'h4);
    expect_irq_error_line(1'b1, "error line with UE set and enabled");
    env.regs.irq_clear(32'h0);
    env.regs.irq_clear(32'hB);
    expect_irq_status(32'h4, 32'hF, "status after clears of other bits");
    env.regs.clear_record(2, slice);
    expect_irq_status(32'h4, 32'hF, "status after the record was cleared");
    expect_irq_error_line(1'b1, "error line after the record was cleared");
    env.regs.irq_clear(32'h4);
    expect_irq_error_line(1'b0, "error line after the UE clear");
    expect_irq_status(32'h0, 32'hF, "status after the UE clear");

    // Request error
    request = illegal(2, env.line_in(6, 51, 0), 1);
    env.port[2].send(request);
    expect_response(request, RSP_ERROR, "illegal request");
    settle();
    expect_irq_status(32'h1, 32'hF, "status after an illegal request");
    expect_irq_error_line(1'b0, "error line with only UE enabled");
    env.regs.irq_enable(32'h1);
    expect_irq_error_line(1'b1, "error line with REQ_ERR enabled");
    env.regs.irq_clear(32'h1);
    expect_irq_error_line(1'b0, "error line after the REQ_ERR clear");
    env.regs.check_record(0, 0, "request record after the interrupt clear", int'(ERR_REQ_PART), 1,
                          longint'(request.addr), 0, 6);

    // Correctable data error in way 0 of an untouched set
    write(0, line, 0, request);
    flip_data(slice, set, 0, 0, 1, 9);
    env.wait_cycles(2);
    read(1, line, 0, request);
    settle();
    expect_irq_status(32'h2, 32'hF, "status after a correctable error");
    env.regs.check_record(1, slice, "correctable record", int'(ERR_DATA_CE), 1, data_info(
                          set, 0, 0, 1), 0);
    env.regs.irq_enable(32'h2);
    expect_irq_error_line(1'b1, "error line with CE enabled");

    // Writes of the other status bits leave the record
    env.regs.write_checked(lgn_reg_helper::record_base(1, slice), 32'h7FFF_FFFF);
    env.regs.check_record(1, slice, "correctable record after a write without VALID",
                          int'(ERR_DATA_CE), 1, data_info(set, 0, 0, 1), 0);
    env.regs.irq_clear(32'h2);
    expect_irq_error_line(1'b0, "error line after the CE clear");
    env.regs.check_record(1, slice, "correctable record after the interrupt clear",
                          int'(ERR_DATA_CE), 1);

    // Maintenance done drives only its own line
    env.regs.irq_enable(32'hF);
    env.regs.maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, lgn_env::addr_of(line),
                         env.regs.maint_limit(), slverr);
    if (slverr) fail("clean by address refused");
    expect_irq_status(32'h8, 32'hF, "status after a clean");
    expect_irq_maint_line(1'b1, "maintenance line after a clean");
    expect_irq_error_line(1'b0, "error line after a clean");
    env.regs.read_checked(REG_STATUS, value);
    if (value != 32'h0000_00FF) fail($sformatf("STATUS %h after the clean", value));
    env.regs.irq_clear(32'h8);
    expect_irq_maint_line(1'b0, "maintenance line after its clear");
    env.regs.irq_enable(32'h0);
    env.regs.irq_status(status);
    if (status != 0) fail($sformatf("IRQ_STATUS %h at the end", status));
  endtask

  // Refused writes keep a value that is not the reset value, back to back and counted
  // exactly, and a MAINT_CMD write during a command is refused while the command runs on
  task reg_refused_kept();
    addr_t waymask = lgn_reg_helper::part_register(2, REG_PART_WAYMASK);
    addr_t quota = lgn_reg_helper::part_register(5, REG_PART_QUOTA);
    addr_t refused_addr[$];
    data_t refused_data[$];
    data_t kept[$];
    logged_t list[$];
    data_t value;
    bit slverr;
    lgn_tb_request requests[$];

    env.regs.set_way_mask(2, 16'h00F0, slverr);
    env.regs.set_quota(5, 100, slverr);
    env.regs.set_control(1'b1, 8, slverr);
    env.regs.write_checked(REG_CNT_SEL, 32'h0002_0103);

    refused_addr = '{waymask, waymask, quota, quota, REG_CTRL, REG_CTRL, REG_CTRL, REG_CNT_SEL};
    refused_data = '{
        32'h0,
        32'hFFFF_0000,
        32'h8000_0000,
        32'hFFFF_FFFF,
        32'h0000_0300,
        32'h0000_1900,
        32'h0000_0001,
        32'h0003_0000
    };
    kept = '{32'h00F0, 32'h00F0, 32'd100, 32'd100, 32'h0801, 32'h0801, 32'h0801, 32'h0002_0103};
    foreach (refused_addr[index]) begin
      logged_t expected;
      env.regs.write(refused_addr[index], refused_data[index], slverr);
      if (!slverr)
        fail($sformatf(
             "write %h to %h completed without PSLVERR", refused_data[index], refused_addr[index]));
      expected.cycle = env.apb.done_cycle;
      expected.key   = env.apb.done_cycle;
      expected.code  = int'(ERR_REG_REFUSED);
      expected.info  = (longint'(refused_data[index]) << 12) | longint'(refused_addr[index]);
      expected.slice = 0;
      list.push_back(expected);
    end
    check_record_timed(0, 0, list, "request record after eight refused writes", 1'b1);
    foreach (refused_addr[index]) begin
      env.regs.read_checked(refused_addr[index], value);
      if (value != kept[index])
        fail($sformatf(
             "%h reads %h after refused write %h, expected %h",
             refused_addr[index],
             value,
             refused_data[index],
             kept[index]
             ));
    end

    // A second command while the first runs
    env.regs.clear_record(0, 0);
    list.delete();
    for (int unsigned k = 0; k < 24; k++) begin
      lgn_tb_request request = lgn_tb_request::make_write(
          lgn_env::addr_of(env.line_in(k % NUM_SLICES, 200 + k, 0)), 63, 0
      );
      env.port[k%NUM_PORTS].send(request);
      requests.push_back(request);
    end
    foreach (requests[index]) expect_response(requests[index], RSP_ACK, "write of a dirty line");
    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) fail("clean of every line refused");
    env.regs.write(REG_MAINT_CMD, 32'h0000_0022, slverr);
    if (!slverr) fail("MAINT_CMD written during a command without PSLVERR");
    begin
      logged_t expected;
      expected.cycle = env.apb.done_cycle;
      expected.key   = env.apb.done_cycle;
      expected.code  = int'(ERR_REG_REFUSED);
      expected.info  = (longint'(32'h22) << 12) | longint'(REG_MAINT_CMD);
      expected.slice = 0;
      list.push_back(expected);
    end
    env.regs.read_checked(REG_STATUS, value);
    if (!value[8]) fail($sformatf("STATUS %h during the clean, MAINT_BUSY expected", value));
    env.regs.read_checked(REG_MAINT_CMD, value);
    if (value != 32'h0000_0021) fail($sformatf("MAINT_CMD reads %h during the clean", value));
    check_record_timed(0, 0, list, "request record after a command during a command", 1'b1);
    begin
      bit done;
      env.regs.wait_maintenance(env.regs.maint_limit(), done);
    end
    foreach (requests[index]) expect_writes(requests[index].line(), 1, "line of the clean");

    env.regs.set_way_mask(2, 16'hFFFF, slverr);
    env.regs.set_quota(5, 32'h7FFF_FFFF, slverr);
    env.regs.set_control(1'b0, INTERVAL_LOG2_RESET, slverr);
  endtask
endclass
