// Maintenance commands, drains, scrubbing, stashing and the counters
class lgn_test_maint extends lgn_test_checked;
  localparam int unsigned SCRUB_TEST_PERIOD = 16;

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "maint_rand_flush": set_budget(2 * 80, 4, 2000);
      "quota_occupancy": set_budget(2 * 40, 3, 4000);
      "scrub_single_bit", "scrub_double_bit": set_budget(24, 1, env.sets * NUM_WAYS * 8 + 2000);
      "scrub_period": set_budget(8, 0, 4 * env.sets * SCRUB_TEST_PERIOD + 2000);
      "maint_reset_mid_walk", "maint_first_cycle": set_budget(40, 4, 4000);
      default: set_budget(120, 4, 2000);
    endcase
    if (variant == "maint_first_cycle") first_cycle_command();
    env.wait_ready();
    env.regs.clear_all_records();
    case (variant)
      "maint_rand_flush": rand_flush();
      "maint_flush_under_misses": flush_under_misses(1'b0);
      "maint_invalidate_under_misses": flush_under_misses(1'b1);
      "maint_scope_commands": scope_commands();
      "maint_reset_mid_walk": reset_mid_walk();
      "maint_first_cycle": first_cycle_after_reset();
      "quota_occupancy": quota_occupancy();
      "waymask_dirty": waymask_dirty();
      "scrub_single_bit": scrub_single_bit();
      "scrub_double_bit": scrub_double_bit();
      "scrub_period": scrub_period();
      "stash_enable": stash_enable();
      "counters_partition": counters_partition();
      default: fail($sformatf("unknown maintenance test %s", variant));
    endcase
    env.flush_at_end = 1;
  endtask

  // CHECKS
  task run_maintenance(lgn_mt_op_e op, lgn_mt_scope_e scope, int unsigned part, line_addr_t line,
                       string what);
    bit slverr;
    env.regs.maintenance(op, scope, part, lgn_env::addr_of(line, 17), env.regs.maint_limit(),
                         slverr);
    if (slverr) fail($sformatf("%s: command refused", what));
  endtask

  task set_mask(int unsigned part, logic [15:0] mask);
    bit slverr;
    env.regs.set_way_mask(part, mask, slverr);
    if (slverr) fail($sformatf("way mask %h of partition %0d refused", mask, part));
  endtask

  task set_quota(int unsigned part, data_t lines);
    bit slverr;
    env.regs.set_quota(part, lines, slverr);
    if (slverr) fail($sformatf("quota %0d of partition %0d refused", lines, part));
  endtask

  // FULL FLUSH
  // Random traffic, then clean-all, more traffic, then invalidate-all; memory must equal
  // the model whenever a flush reports done
  task rand_flush();
    lgn_traffic_cfg cfg = new();
    line_addr_t touched[$];
    cfg.requests_per_port = 50;
    cfg.conflict_sets = 4;
    cfg.conflict_tags = 24;
    cfg.parts = '{0, 1, 2, 3};
    cfg.read_percent = 40;
    cfg.write_percent = 45;
    env.regs.set_stash_enable(2, 1'b1);
    env.regs.end_interval();
    env.regs.irq_enable(32'h8);

    env.random_traffic(cfg);
    env.drain();
    env.regs.flush_all(1'b0);
    void'(env.model.compare_memory());
    expect_irq_status(32'h8, 32'h8, "interrupt status after clean-all");
    expect_irq_maint_line(1'b1, "maintenance interrupt after clean-all");
    env.regs.irq_clear(32'h8);
    expect_irq_maint_line(1'b0, "maintenance interrupt after the clear");

    cfg.requests_per_port = 30;
    env.random_traffic(cfg);
    env.drain();
    env.regs.flush_all(1'b1);
    void'(env.model.compare_memory());
    foreach (env.model.expected[line]) if (touched.size() < 8) touched.push_back(line);
    foreach (touched[index])
      read_expect(index % NUM_PORTS, touched[index], 1'b0, "line after invalidate-all");
    wait_slice_idle(0);
    env.drain();
    env.regs.flush_all(1'b1);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      for (int unsigned part = 0; part < 4; part++)
        expect_counter(slice, CNT_OCC, part, 0, "occupancy after invalidate-all");
  endtask

  // DR-6 and SR-3: a flush starts while a miss has chosen a dirty victim whose AW is held
  // off, beside a partial-write miss that waits for its fill
  task flush_under_misses(bit invalidate);
    int unsigned slice = 3;
    line_addr_t dirty_line = env.line_in(slice, 2, 0);
    line_addr_t miss_line = env.line_in(slice, 2, 1);
    line_addr_t partial_line = env.line_in(slice, 8, 0);
    line_addr_t others[$];
    lgn_tb_request partial;
    lgn_tb_request miss;
    lgn_tb_request request;
    bit slverr;
    bit done;
    int unsigned reads_before;

    // One way for partition 1, so its next miss in set 2 evicts its dirty line
    set_mask(1, 16'h0001);
    env.regs.end_interval();
    for (int unsigned set = 5; set < 7; set++) begin
      fill_set(0, slice, set, 2, 0, 1'b1);
      fill_set(1, 5, set, 2, 0, 1'b1);
      for (int unsigned k = 0; k < 2; k++) begin
        others.push_back(env.line_in(slice, set, k));
        others.push_back(env.line_in(5, set, k));
      end
    end
    write(2, dirty_line, 1, request);
    wait_slice_idle(slice);

    env.mem[slice].hold_reads = 1;
    reads_before = env.mem[slice].reads;
    partial = lgn_tb_request::make_write(lgn_env::addr_of(partial_line, 8), 20, 0);
    env.port[3].send(partial);
    while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    env.mem[slice].aw_ready_percent = 0;
    miss = lgn_tb_request::make_read(lgn_env::addr_of(miss_line), 63, 1);
    env.port[4].send(miss);
    while (!env.mem[slice].vif.aw_valid) env.wait_cycles(1);

    env.regs.start_maintenance(invalidate ? MT_OP_INVAL : MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) fail("flush refused");
    env.wait_cycles(300);
    env.mem[slice].aw_ready_percent = 100;
    env.mem[slice].hold_reads = 0;
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    memory_matches(dirty_line, "victim held at the AW when the flush began");
    foreach (others[index]) memory_matches(others[index], "dirty line at the flush");
    if (invalidate) memory_matches(partial_line, "partial write in flight at the invalidate");
    expect_response(partial, RSP_ACK, "partial write under the flush");
    expect_response(miss, RSP_DATA, "miss that evicted the dirty line");
    wait_slice_idle(slice);
    if (invalidate) begin
      foreach (others[index])
      read_expect(index % 8, others[index], 1'b0, "line after invalidate-all");
      read_expect(5, miss_line, 1'b0, "line allocated before the invalidate", 1);
      read_expect(6, partial_line, 1'b0, "partial write allocated before the invalidate");
    end else begin
      foreach (others[index]) read_expect(index % 8, others[index], 1'b1, "line after clean-all");
    end
  endtask

  // Commands by address and by partition, each clean and invalidate, then an address
  // command on a line in the write-back buffer and on a line with waiting requests
  task scope_commands();
    line_addr_t x_line = env.line_in(4, 120, 0);  // partition 3
    line_addr_t y_line = env.line_in(4, 121, 0);  // partition 2, same slice
    line_addr_t z_line = env.line_in(6, 121, 0);  // partition 2
    line_addr_t a_line = env.line_in(1, 122, 0);  // partition 3
    lgn_tb_request request;
    write(0, x_line, 3, request);
    write(1, y_line, 2, request);
    write(2, z_line, 2, request);
    write(3, a_line, 3, request);
    env.drain();

    // Address scope goes to the line's slice only
    run_maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, x_line, "clean by address");
    memory_matches(x_line, "line after clean by address");
    expect_writes(x_line, 1, "clean by address");
    expect_writes(y_line, 0, "other line of the slice after clean by address");
    expect_writes(z_line, 0, "line of another slice after clean by address");
    read_expect(4, x_line, 1'b1, "line after clean by address", 3);
    expect_counter(4, CNT_OCC, 3, 1, "occupancy after clean by address");

    write(0, x_line, 3, request);
    run_maintenance(MT_OP_INVAL, MT_SCOPE_ADDR, 0, x_line, "invalidate by address");
    memory_matches(x_line, "line after invalidate by address");
    expect_writes(x_line, 2, "invalidate by address");
    expect_counter(4, CNT_OCC, 3, 0, "occupancy after invalidate by address");
    read_expect(4, x_line, 1'b0, "line after invalidate by address", 3);
    expect_writes(y_line, 0, "other line of the slice after invalidate by address");

    // Partition scope
    write(0, x_line, 3, request);
    run_maintenance(MT_OP_CLEAN, MT_SCOPE_PART, 3, '0, "clean by partition");
    memory_matches(x_line, "partition 3 line after clean by partition");
    memory_matches(a_line, "partition 3 line after clean by partition");
    expect_writes(x_line, 3, "clean by partition");
    expect_writes(a_line, 1, "clean by partition");
    expect_writes(y_line, 0, "partition 2 line after clean by partition");
    expect_writes(z_line, 0, "partition 2 line after clean by partition");
    read_expect(5, a_line, 1'b1, "partition 3 line after clean by partition", 3);
    run_maintenance(MT_OP_INVAL, MT_SCOPE_PART, 3, '0, "invalidate by partition");
    expect_counter(4, CNT_OCC, 3, 0, "partition 3 occupancy after invalidate by partition");
    expect_counter(1, CNT_OCC, 3, 0, "partition 3 occupancy after invalidate by partition");
    expect_counter(4, CNT_OCC, 2, 1, "partition 2 occupancy after invalidate of partition 3");
    read_expect(5, a_line, 1'b0, "partition 3 line after invalidate by partition", 3);
    read_expect(6, y_line, 1'b1, "partition 2 line after invalidate of partition 3", 2);
    expect_writes(y_line, 0, "partition 2 line after invalidate of partition 3");

    writeback_buffer_command();
    chain_command();
  endtask

  // The line is in the write-back buffer with its AW held off; a second command while the
  // first runs is refused
  task writeback_buffer_command();
    int unsigned slice = 3;
    line_addr_t dirty_line = env.line_in(slice, 9, 0);
    line_addr_t miss_line = env.line_in(slice, 9, 1);
    lgn_tb_request request;
    lgn_tb_request miss;
    data_t value;
    data_t command;
    bit slverr;
    bit done;
    set_mask(1, 16'h0001);
    env.regs.end_interval();
    write(0, dirty_line, 1, request);
    wait_slice_idle(slice);
    env.mem[slice].aw_ready_percent = 0;
    miss = lgn_tb_request::make_read(lgn_env::addr_of(miss_line), 63, 1);
    env.port[1].send(miss);
    while (!env.mem[slice].vif.aw_valid) env.wait_cycles(1);

    env.regs.irq_enable(32'h8);
    env.regs.irq_clear(32'hF);
    env.regs.clear_record(0, 0);
    command = env.regs.maint_command(MT_OP_CLEAN, MT_SCOPE_ADDR, 0);
    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, lgn_env::addr_of(dirty_line), slverr);
    if (slverr) fail("clean of a line in the write-back buffer refused");
    env.regs.read_checked(REG_STATUS, value);
    if (!value[8]) fail("STATUS.MAINT_BUSY low while a command waits for a held write-back");
    env.regs.write(REG_MAINT_CMD, env.regs.maint_command(MT_OP_INVAL, MT_SCOPE_ALL, 0), slverr);
    if (!slverr) fail("MAINT_CMD written while busy completed without PSLVERR");
    settle();
    env.regs.check_record(0, 0, "request record after a command while busy", int'(ERR_REG_REFUSED),
                          1, (longint'(env.regs.maint_command(MT_OP_INVAL, MT_SCOPE_ALL, 0
                          )) << 12) | longint'(REG_MAINT_CMD), 0, 0);
    env.regs.read_checked(REG_MAINT_CMD, value);
    if (value != command) fail($sformatf("MAINT_CMD reads %h, expected %h", value, command));

    env.wait_cycles(200);
    env.mem[slice].aw_ready_percent = 100;
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    memory_matches(dirty_line, "line cleaned from the write-back buffer");
    expect_irq_status(32'h8, 32'h8, "interrupt status after the command");
    expect_irq_maint_line(1'b1, "maintenance interrupt");
    expect_response(miss, RSP_DATA, "miss that evicted the line");
    set_mask(1, 16'hFFFF);
    env.regs.end_interval();
  endtask

  // Invalidate by address of a line whose fill is held, with writes and a read chained
  task chain_command();
    int unsigned slice = 0;
    line_addr_t line = env.line_in(slice, 130, 0);
    lgn_tb_request chain[$];
    bit slverr;
    bit done;
    int unsigned reads_before = env.mem[slice].reads;
    env.mem[slice].hold_reads = 1;
    chain.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 0), 7, 0));
    chain.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 16), 7, 0));
    chain.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 40), 7, 0));
    chain.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    env.port[0].send(chain[0]);
    while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    for (int unsigned index = 1; index < 4; index++) env.port[index].send(chain[index]);
    env.wait_cycles(40);
    env.regs.start_maintenance(MT_OP_INVAL, MT_SCOPE_ADDR, 0, lgn_env::addr_of(line), slverr);
    if (slverr) fail("invalidate of a line with waiting requests refused");
    env.wait_cycles(200);
    env.mem[slice].hold_reads = 0;
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    foreach (chain[index])
      expect_response(chain[index], index == 3 ? RSP_DATA : RSP_ACK, "chained request");
  endtask

  // RESET AND MAINTENANCE
  task write_dirty_lines(int unsigned set);
    lgn_tb_request requests[$];
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        lgn_tb_request request = lgn_tb_request::make_write(
            lgn_env::addr_of(env.line_in(port, set + k, 0)), 63, 0
        );
        env.port[port].send(request);
        requests.push_back(request);
      end
    end
    foreach (requests[index]) expect_response(requests[index], RSP_ACK, "write");
  endtask

  task expect_idle_registers(string what);
    data_t value;
    env.regs.read_checked(REG_MAINT_STATUS, value);
    if (value != 0) fail($sformatf("%s: MAINT_STATUS %h, expected 0", what, value));
    env.regs.read_checked(REG_STATUS, value);
    if (value[8]) fail($sformatf("%s: STATUS.MAINT_BUSY set", what));
    env.regs.read_checked(REG_MAINT_CMD, value);
    if (value != 0) fail($sformatf("%s: MAINT_CMD %h, expected 0", what, value));
    expect_irq_status(32'h0, 32'hF, what);
  endtask

  // Reset in the middle of a clean-all walk
  task reset_mid_walk();
    bit slverr;
    write_dirty_lines(40);
    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) fail("clean-all refused");
    env.wait_cycles(env.sets);
    env.reset_dut(4);
    env.wait_ready();
    expect_idle_registers("after a reset in the middle of a walk");
    write_dirty_lines(50);
    env.regs.flush_all(1'b0);
    void'(env.model.compare_memory());
  endtask

  // A clean-all queued during reset starts in the first cycle after rst_ni rises
  bit first_command_refused;
  bit first_command_sent;

  task first_cycle_command();
    fork
      begin
        env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, first_command_refused);
        first_command_sent = 1;
      end
    join_none
  endtask

  task first_cycle_after_reset();
    bit done;
    bit slverr;
    while (!first_command_sent) env.wait_cycles(1);
    if (first_command_refused) fail("clean-all in the first cycle after reset refused");
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    expect_irq_status(32'h8, 32'hF, "interrupt status after the first command");
    write_dirty_lines(60);

    // Again after a reset under a walk
    env.regs.start_maintenance(MT_OP_INVAL, MT_SCOPE_ALL, 0, '0, slverr);
    env.wait_cycles(20);
    fork
      env.reset_dut(4);
      begin
        while (!env.in_reset) env.wait_cycles(1);
        env.regs.start_maintenance(MT_OP_INVAL, MT_SCOPE_ALL, 0, '0, slverr);
        if (slverr) fail("invalidate-all in the first cycle after a reset refused");
      end
    join
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    write_dirty_lines(70);
    env.regs.flush_all(1'b0);
    void'(env.model.compare_memory());
  endtask

  // QUOTA AND MASK
  // The quota drops below the occupancy: after the boundary and the drain the occupancy of
  // every slice stays at or below it under more traffic, and nothing is lost
  task quota_occupancy();
    lgn_traffic_cfg cfg = new();
    data_t value;
    bit traffic_done;
    cfg.parts = '{2};
    cfg.requests_per_port = 40;
    cfg.address_lines = 600;
    cfg.max_outstanding = 8;
    env.random_traffic(cfg);
    env.drain();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, 2, value);
      if (value <= 3)
        fail($sformatf("slice %0d: occupancy %0d before the drain, need above 3", slice, value));
    end

    set_quota(2, 3);
    env.regs.end_interval();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      longint start = env.cycle;
      do begin
        read_counter(slice, CNT_OCC, 2, value);
        if (env.cycle - start > env.regs.maint_limit()) begin
          fail($sformatf("slice %0d: occupancy %0d after the drain to quota 3", slice, value));
          break;
        end
      end while (value > 3);
    end

    cfg.requests_per_port = 20;
    traffic_done = 0;
    fork
      begin
        env.random_traffic(cfg);
        traffic_done = 1;
      end
      while (!traffic_done) begin
        int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
        read_counter(slice, CNT_OCC, 2, value);
        if (value > 3) fail($sformatf("slice %0d: occupancy %0d over quota 3", slice, value));
        env.wait_cycles(50);
      end
    join
    env.drain();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      read_counter(slice, CNT_OCC, 2, value);
      if (value > 3) fail($sformatf("slice %0d: settled occupancy %0d over quota 3", slice, value));
      env.regs.check_record(2, slice, $sformatf("uncorrectable record of slice %0d", slice), -1, 0);
    end
  endtask

  // DR-18: the mask leaves partition 1 only the ways 12 to 15 of a set it filled with dirty
  // lines. Its misses evict only those four, the rest stay and hit, and a flush loses nothing.
  task waymask_dirty();
    int unsigned slice = 6;
    int unsigned set = 80;
    fill_set(0, slice, set, NUM_WAYS, 1, 1'b1);
    set_mask(1, 16'hF000);
    env.regs.end_interval();
    fill_set(1, slice, set, 8, 1, 1'b0, NUM_WAYS);
    for (int unsigned k = 0; k < NUM_WAYS; k++)
      expect_writes(env.line_in(slice, set, k), k >= 12 ? 1 : 0, "line of the filled set");
    for (int unsigned k = 0; k < 12; k++)
      read_expect(2, env.line_in(slice, set, k), 1'b1, "line outside the mask", 1);
    env.drain();
    env.regs.flush_all(1'b0);
    void'(env.model.compare_memory());
  endtask

  // SCRUBBER
  // Cycles for the scrubber to pass every way of every set twice at the given period
  function longint scrub_passes(int unsigned period);
    return longint'(env.sets) * NUM_WAYS * period * 2 + 100;
  endfunction

  // Single-bit errors in a data word, a tag entry and a replacement entry of idle sets are
  // corrected by the scrubber, so the requests that come later find nothing
  task scrub_single_bit();
    int unsigned slice = 2;
    data_t status;
    fill_set(0, slice, 20, 2, 0, 1'b0);
    fill_set(0, slice, 21, 1, 0, 1'b0);
    fill_set(0, slice, 23, 1, 0, 1'b0);
    env.regs.clear_record(1, slice);
    flip_data(slice, 20, 1, 1, 3, 10);
    flip_tag(slice, 21, 0, 4);
    flip_repl(slice, 23, 3);
    env.wait_cycles(2);
    env.regs.set_scrub(1);
    env.wait_cycles(scrub_passes(1));
    env.regs.set_scrub(0);
    env.wait_cycles(40);
    env.regs.check_record(1, slice, "correctable record after the scrub", -1, 3, -1, 1);
    env.regs.read_status_word(1, slice, status);
    if (!(status[28:24] inside {5'(ERR_DATA_CE), 5'(ERR_TAG_CE), 5'(ERR_REPL_PARITY)}))
      fail($sformatf("first scrub event has code %0d", status[28:24]));
    env.regs.check_record(2, slice, "uncorrectable record after the scrub", -1, 0);

    env.regs.clear_record(1, slice);
    read_expect(1, env.line_in(slice, 20, 1), 1'b1, "scrubbed data line");
    read_expect(1, env.line_in(slice, 21, 0), 1'b1, "line of the scrubbed tag row");
    read_expect(1, env.line_in(slice, 23, 0), 1'b1, "line of the scrubbed replacement row");
    settle();
    env.regs.check_record(1, slice, "correctable record at the later reads", -1, 0);
  endtask

  // The scrubber of an idle slice visits one set per period when the set is empty and
  // one way per period otherwise. Sets A and A + SETS/2 each hold one line whose tag entry
  // has a single-bit error, so the correctable record sees the two sets in turn. Each
  // event is timed by polling the record, and the entry is flipped again once its event
  // is seen, so the next pass finds it too. A populated set may cost one more period when
  // the step after its last line finds no way left, so that much is allowed.
  task scrub_period();
    int unsigned slice = 3;
    int unsigned half = env.sets / 2;
    int unsigned scrubbed_sets[2] = '{100, 100 + env.sets / 2};
    longint seen_at[$];
    int unsigned seen_set[$];
    longint slack = 16 + 8;  // record delay and polling
    longint limit;
    longint start;
    data_t status;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;

    foreach (scrubbed_sets[index]) fill_set(0, slice, scrubbed_sets[index], 1, 0, 1'b0);
    env.regs.clear_record(1, slice);
    foreach (scrubbed_sets[index]) flip_tag(slice, scrubbed_sets[index], 0, 5);
    env.wait_cycles(2);
    env.regs.set_scrub(SCRUB_TEST_PERIOD);
    start = env.cycle;
    limit = longint'(env.sets + 2) * SCRUB_TEST_PERIOD + 200;

    // Three events: the first set found, the other one, the first again
    while (seen_at.size() < 3) begin
      env.regs.read_status_word(1, slice, status);
      if (status[31]) begin
        env.regs.read_record(1, slice, valid, code, count, info);
        seen_at.push_back(env.cycle);
        seen_set.push_back(int'(info[51:8]));
        if (code != ERR_TAG_CE || count != 1 || info[3:0] != 0)
          fail($sformatf(
               "scrub event %0d: code %0d count %0d info %h, expected one ERR_TAG_CE on way 0",
               seen_at.size(),
               code,
               count,
               info
               ));
        // The next step in the same set reads its tag row again, so the entry is flipped
        // again only once the scrubber has moved on
        env.wait_cycles(4 * SCRUB_TEST_PERIOD);
        env.regs.clear_record(1, slice);
        if (seen_at.size() < 3) flip_tag(slice, int'(info[51:8]), 0, 5);
        start = env.cycle;
      end
      if (env.cycle - start > limit) begin
        fail($sformatf("no scrub event within %0d cycles at period %0d", limit, SCRUB_TEST_PERIOD));
        break;
      end
    end
    env.regs.set_scrub(0);

    if (seen_at.size() == 3) begin
      longint half_pass = longint'(half) * SCRUB_TEST_PERIOD;
      for (int index = 1; index < 3; index++) begin
        longint gap = seen_at[index] - seen_at[index-1];
        if (seen_set[index] == seen_set[index-1] ||
            (seen_set[index] != scrubbed_sets[0] && seen_set[index] != scrubbed_sets[1]))
          fail($sformatf("scrub events in sets %0d then %0d", seen_set[index-1], seen_set[index]));
        if (gap < half_pass - slack || gap > half_pass + SCRUB_TEST_PERIOD + slack)
          fail($sformatf(
               "scrub events in sets %0d and %0d are %0d cycles apart, expected %0d sets at period %0d (%0d to %0d cycles)",
               seen_set[index-1],
               seen_set[index],
               gap,
               half,
               SCRUB_TEST_PERIOD,
               half_pass - slack,
               half_pass + SCRUB_TEST_PERIOD + slack
               ));
      end
      lgn_report::info($sformatf(
                       "scrub events %0d and %0d cycles apart, a half pass at period %0d is %0d",
                       seen_at[1] - seen_at[0],
                       seen_at[2] - seen_at[1],
                       SCRUB_TEST_PERIOD,
                       half_pass
                       ));
    end
    env.wait_cycles(40);
    env.regs.clear_record(1, slice);
    env.regs.check_record(2, slice, "uncorrectable record after the scrub", -1, 0);
    foreach (scrubbed_sets[index])
      read_expect(1, env.line_in(slice, scrubbed_sets[index], 0), 1'b1, "line of a scrubbed set");
  endtask

  // A double-bit error found by the scrubber is logged and stays poisoned
  task scrub_double_bit();
    int unsigned slice = 3;
    int unsigned set = 30;
    line_addr_t line = env.line_in(slice, set, 0);
    data_t status;
    lgn_tb_request request;
    fill_set(0, slice, set, 1, 0, 1'b1);
    flip_data(slice, set, 0, 0, 1, 2);
    flip_data(slice, set, 0, 0, 1, 7);
    env.model.poison_word(line, 1);
    env.wait_cycles(2);
    env.regs.set_scrub(1);
    env.wait_cycles(scrub_passes(1));
    env.regs.set_scrub(0);
    env.wait_cycles(40);
    env.regs.read_status_word(2, slice, status);
    if (status[15:0] == 0) fail("the scrubber did not log the double-bit error");
    env.regs.check_record(2, slice, "uncorrectable record after the scrub", int'(ERR_DATA_UE), -1,
                          data_info(set, 0, 0, 1));
    env.regs.check_record(1, slice, "correctable record after the scrub", -1, 0);
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("double-bit word read as clean after the scrub");
  endtask

  // STASHING
  // Partition 5 stashes with STASH.EN set, partition 6 reads the lines after partition 7
  // streamed through the same sets; with STASH.EN clear partition 8 stashes to memory
  // on a miss and in place on a hit
  task stash_enable();
    int unsigned slice = 7;
    line_addr_t stashed[$];
    line_addr_t line;
    lgn_tb_request request;
    env.regs.set_stash_enable(5, 1'b1);
    env.regs.end_interval();
    for (int unsigned set = 12; set < 14; set++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        line = env.line_in(slice, set, k);
        env.port[0].execute(lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, 5));
        stashed.push_back(line);
      end
    end
    for (int unsigned k = 0; k < 40; k++) begin
      lgn_tb_request streams[2];
      for (int unsigned set = 12; set < 14; set++) begin
        streams[set-12] =
            lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 100 + k)), 63, 7);
        env.port[2+set-12].send(streams[set-12]);
      end
      foreach (streams[index]) wait_done(streams[index]);
    end
    foreach (stashed[index]) begin
      read_expect(1, stashed[index], 1'b1, "stashed line read by the consumer", 6);
      if (env.mem[slice].reads_of(stashed[index]) != 0)
        fail($sformatf("stashed line %h was fetched from memory", stashed[index]));
    end

    // STASH.EN clear: a miss is written to memory without allocation
    slice = 4;
    line  = env.line_in(slice, 15, 0);
    env.port[0].execute(lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, 8));
    expect_writes(line, 1, "STASH miss without allocation");
    if (env.mem[slice].reads_of(line) != 0) fail("full-line STASH without allocation read memory");
    read_expect(1, line, 1'b0, "line after a STASH without allocation", 8);

    // and a hit updates the line in place
    line = env.line_in(slice, 16, 0);
    read_expect(1, line, 1'b0, "line before the STASH hit", 8);
    env.port[0].execute(lgn_tb_request::make_stash(lgn_env::addr_of(line, 5), 35, 8));
    expect_writes(line, 0, "STASH hit");
    if (env.mem[slice].reads_of(line) != 1) fail("STASH hit read memory");
    read_expect(1, line, 1'b1, "line after the STASH hit", 8);
  endtask

  // COUNTERS
  // Counts follow from the spec's rules on fresh sets: every first touch misses and
  // every later touch of a resident line hits, under the requesting partition
  task counters_partition();
    int unsigned slice = 3;
    lgn_tb_request request;
    data_t first;
    data_t second;
    int unsigned waits;
    for (int unsigned k = 0; k < 6; k++) read(0, env.line_in(slice, 60 + k, 0), 9, request);
    for (int unsigned k = 0; k < 6; k++) read(0, env.line_in(slice, 60 + k, 0), 9, request);
    for (int unsigned k = 0; k < 2; k++) begin
      request =
          lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(slice, 60 + k, 0), 3), 9, 9);
      env.port[0].execute(request);
    end
    for (int unsigned k = 0; k < 3; k++) write(1, env.line_in(slice, 70 + k, 0), 10, request);
    read(2, env.line_in(slice, 60, 0), 11, request);
    env.drain();

    expect_counter(slice, CNT_MISS, 9, 6, "misses");
    expect_counter(slice, CNT_HIT, 9, 8, "hits");
    expect_counter(slice, CNT_OCC, 9, 6, "occupancy");
    expect_counter(slice, CNT_MISS, 10, 3, "misses");
    expect_counter(slice, CNT_HIT, 10, 0, "hits");
    expect_counter(slice, CNT_OCC, 10, 3, "occupancy");
    expect_counter(slice, CNT_HIT, 11, 1, "hit on another partition's line");
    expect_counter(slice, CNT_MISS, 11, 0, "misses");
    expect_counter(slice, CNT_OCC, 11, 0, "occupancy");
    for (int unsigned other = 0; other < NUM_SLICES; other++) begin
      if (other == slice) continue;
      expect_counter(other, CNT_HIT, 9, 0, "hits in another slice");
      expect_counter(other, CNT_MISS, 9, 0, "misses in another slice");
    end

    // A read does not clear, and CNT_DATA answers within 64 cycles
    waits = env.apb.wait_states;
    read_counter(slice, CNT_HIT, 9, first);
    if (env.apb.wait_states - waits > 64)
      fail($sformatf("CNT_DATA read took %0d wait states", env.apb.wait_states - waits));
    read_counter(slice, CNT_HIT, 9, second);
    if (first != second) fail($sformatf("hit counter read %0d then %0d", first, second));

    // Reset clears every counter
    env.reset_dut(4);
    env.wait_ready();
    expect_counter(slice, CNT_HIT, 9, 0, "hits after reset");
    expect_counter(slice, CNT_MISS, 9, 0, "misses after reset");
    expect_counter(slice, CNT_OCC, 9, 0, "occupancy after reset");
  endtask
endclass
