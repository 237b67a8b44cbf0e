// A clean of every line whose one write-back gets its B 40,000 cycles late, with a drain
// that becomes due meanwhile
class lgn_test_maint_slow_b extends lgn_test_checked;
  localparam int unsigned SLICE = 3;
  localparam int unsigned PART = 3;
  localparam longint B_DELAY = 40_000;
  localparam longint POLL_GAP = 1000;
  localparam longint DONE_LIMIT = 4000;  // from the B to done

  function new(string name);
    super.new(name, name);
  endfunction

  virtual task run();
    set_budget(16, 2, B_DELAY + 8000);
    env.wait_ready();
    env.regs.clear_all_records();
    clean_behind_slow_b();
    read_back_all();
  endtask

  function longint walk_cycles();
    return longint'(env.sets) * NUM_WAYS * 2;
  endfunction

  // Partition 3 holds eight clean lines in sets 4 and 5 of slice 3, and partition 0 one
  // dirty line in the last set, which the walk reaches last. Memory holds that
  // write-back's B, so the slice waits on memory for the whole delay after its walk.
  // Quota 0 and an interval boundary are written once the write-back has left, so the
  // drain becomes due while the clean waits. Slice 3 may report its part done only after
  // the B, and its drain may start only then. MAINT_STATUS is polled meanwhile, and the
  // occupancy is read once, shortly before the B.
  task clean_behind_slow_b();
    line_addr_t dirty_line = env.line_in(SLICE, env.sets - 1, 0);
    line_addr_t lines[$];
    lgn_tb_request request;
    data_t status;
    data_t occupancy;
    longint start;
    longint due;
    longint done_cycle;
    int unsigned held;
    bit sampled;
    bit slverr;
    bit done;
    int unsigned mismatches;

    for (int unsigned set = 4; set < 6; set++) begin
      fill_set(0, SLICE, set, 4, PART, 1'b0);
      for (int unsigned k = 0; k < 4; k++) lines.push_back(env.line_in(SLICE, set, k));
    end
    held = lines.size();
    write(1, dirty_line, 0, request);
    wait_slice_idle(SLICE);
    expect_counter(SLICE, CNT_OCC, PART, held, "occupancy before the clean");

    env.mem[SLICE].response_delays[dirty_line] = B_DELAY;
    start = env.cycle;
    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) begin
      fail("clean of every line refused");
      return;
    end
    while (!env.mem[SLICE].w_done_cycle.exists(dirty_line)) begin
      if (env.cycle - start > walk_cycles() * 5 / 4) begin
        fail($sformatf("no write-back of the dirty line %0d cycles into the clean",
                       walk_cycles() * 5 / 4));
        return;
      end
      env.wait_cycles(1);
    end
    due = env.mem[SLICE].w_done_cycle[dirty_line];
    lgn_report::info($sformatf("write-back of line %h has its W at cycle %0d, B held %0d cycles",
                               dirty_line, due, B_DELAY));

    env.regs.set_quota(PART, 0, slverr);
    if (slverr) fail("quota 0 refused");
    env.regs.end_interval();

    // Until the B the command stays busy and the drain waits. Each sample is judged by
    // whether the B had been taken when its read ended.
    sampled = 1'b0;
    forever begin
      env.regs.read_checked(REG_MAINT_STATUS, status);
      lgn_report::maint_polls++;
      if (status[1] && !env.mem[SLICE].b_done_cycle.exists(dirty_line)) begin
        fail($sformatf("clean reported done at cycle %0d, before the B of line %h", env.cycle,
                       dirty_line));
        break;
      end
      if (!sampled && env.cycle > due + B_DELAY - 2 * POLL_GAP) begin
        sampled = 1'b1;
        read_counter(SLICE, CNT_OCC, PART, occupancy);
        if (!env.mem[SLICE].b_done_cycle.exists(dirty_line) && occupancy != held)
          fail($sformatf(
               "slice %0d partition %0d occupancy %0d at cycle %0d, before the B: the drain ran during the clean",
               SLICE, PART, occupancy, env.cycle));
      end
      if (status[1]) break;
      if (env.cycle - due > B_DELAY + DONE_LIMIT) begin
        lgn_report::fail_and_finish($sformatf("clean not done %0d cycles after the B was due",
                                              env.cycle - due - B_DELAY));
        return;
      end
      env.wait_cycles(POLL_GAP);
    end
    env.regs.wait_maintenance(DONE_LIMIT, done);
    done_cycle = env.regs.maint_done_cycle;
    mismatches = env.model.compare_memory();
    lgn_report::info($sformatf(
                     "clean done at cycle %0d, B taken at %0d, %0d lines compared, %0d mismatches",
                     done_cycle, env.mem[SLICE].b_done_cycle[dirty_line], env.model.expected.size(),
                     mismatches));
    if (!sampled) fail("occupancy not read before the B");
    if (env.mem[SLICE].b_done_cycle[dirty_line] > done_cycle)
      fail("clean reported done before the B of its write-back");

    // The drain runs once the slice's part of the clean is done
    start = env.cycle;
    do begin
      read_counter(SLICE, CNT_OCC, PART, occupancy);
      if (env.cycle - start > walk_cycles()) begin
        fail($sformatf("drain to quota 0 left occupancy %0d after %0d cycles", occupancy,
                       walk_cycles()));
        break;
      end
    end while (occupancy != 0);
    lgn_report::info($sformatf("partition %0d drained in slice %0d %0d cycles after the clean",
                               PART, SLICE, env.cycle - done_cycle));
    env.drain();
    settle();
    env.regs.check_record(0, 0, "request record after a drain that reached quota 0", -1, 0);
    expect_writes(dirty_line, 1, "dirty line cleaned");
    memory_matches(dirty_line, "dirty line cleaned");
    expect_counter(SLICE, CNT_OCC, 0, 1, "occupancy of partition 0");
    foreach (lines[index]) begin
      expect_writes(lines[index], 0, "clean line drained");
      read_expect(index % NUM_PORTS, lines[index], 1'b0, "drained line");
    end
  endtask
endclass
