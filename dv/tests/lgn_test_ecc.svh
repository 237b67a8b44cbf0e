// Shared steps of the error, maintenance and configuration tests
virtual class lgn_test_checked extends lgn_test;
  typedef logic [31:0] data_t;

  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  pure virtual task run();

  // BUDGET
  // A lone request in an idle slice needs at most a write-back, a fill and the pipeline,
  // the per-tracker term 2L + 128 of the response bound. L is the slowest memory setting
  // plus an allowance for ready stalls.
  function longint memory_latency();
    longint latency = 0;
    foreach (env.mem[slice]) begin
      if (env.mem[slice].latency_max > latency) latency = env.mem[slice].latency_max;
      if (env.mem[slice].write_latency_max > latency) latency = env.mem[slice].write_latency_max;
    end
    return latency + 32;
  endfunction

  function longint request_time();
    return 2 * memory_latency() + 128;
  endfunction

  // Serial requests, maintenance walks and fixed waits of the test, after the reset sweep
  function void set_budget(longint requests, longint walks, longint waits);
    longint budget = env.sets + 16 + requests * request_time() + walks * env.regs.maint_limit() +
        waits + 4000;
    env.cycle_limit = env.cycle + budget;
    lgn_report::info($sformatf("cycle budget %0d", budget));
  endfunction

  // ARRAY LAYOUT
  function int unsigned tag_entry_width();
    return 7 + 1 + 1 + PART_W + (LINE_ADDR_W - $clog2(env.sets));
  endfunction

  function void flip_data(int unsigned slice, int unsigned set, int unsigned way, int unsigned beat,
                          int unsigned word, int unsigned bit_index);
    env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_DATA, 2 * beat + (set % 2)),
             (set / 2) * NUM_WAYS + way, word * 72 + bit_index);
  endfunction

  function void flip_tag(int unsigned slice, int unsigned set, int unsigned way,
                         int unsigned bit_index);
    env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_TAG, 0), set,
             way * tag_entry_width() + bit_index);
  endfunction

  function void flip_repl(int unsigned slice, int unsigned set, int unsigned bit_index);
    env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_REPL, 0), set, bit_index);
  endfunction

  static function longint data_info(int unsigned set, int unsigned way, int unsigned beat,
                                    int unsigned word);
    return (longint'(set) << 8) | longint'(word << 5) | longint'(beat << 4) | longint'(way);
  endfunction

  static function longint way_info(int unsigned set, int unsigned way);
    return (longint'(set) << 8) | longint'(way);
  endfunction

  // LINES
  // The sweep leaves a set empty, so the k-th line installed in an untouched set lands in
  // way k (invalid ways go lowest first).
  task fill_set(int unsigned port, int unsigned slice, int unsigned set, int unsigned count,
                int unsigned part, bit dirty, int unsigned first = 0);
    lgn_tb_request request;
    for (int unsigned k = first; k < first + count; k++) begin
      if (dirty) write(port, env.line_in(slice, set, k), part, request);
      else read(port, env.line_in(slice, set, k), part, request);
      wait_slice_idle(slice);
    end
  endtask

  // Memory holds what the model expects of the line, poison told per beat
  function void memory_matches(line_addr_t line, string what);
    lgn_line wanted = env.model.line_of(line);
    lgn_line memory = env.image.get(line);
    for (int beat = 0; beat < 2; beat++) begin
      if (memory.beat_poisoned(beat) != wanted.beat_poisoned(beat)) begin
        fail($sformatf(
             "%s: memory line %h beat %0d poison %0b, expected %0b",
             what,
             line,
             beat,
             memory.beat_poisoned(
                 beat
             ),
             wanted.beat_poisoned(
                 beat
             )
             ));
        return;
      end
      if (wanted.beat_poisoned(beat)) continue;
      for (int index = beat * 32; index < beat * 32 + 32; index++) begin
        if (memory.data[index] != wanted.data[index]) begin
          fail($sformatf(
               "%s: memory line %h byte %0d is %02h, expected %02h",
               what,
               line,
               index,
               memory.data[index],
               wanted.data[index]
               ));
          return;
        end
      end
    end
  endfunction

  // Read every line the test touched and let the model check the data and poison
  task read_back_all();
    lgn_tb_request requests  [$];
    int unsigned   count = 0;
    env.drain();
    env.cycle_limit += (env.model.expected.num() / NUM_PORTS + 1) * request_time() + 2000;
    foreach (env.model.expected[line]) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[count%NUM_PORTS].send(request);
      requests.push_back(request);
      count++;
    end
    foreach (requests[index]) wait_done(requests[index]);
    lgn_report::info($sformatf("%0d lines read back", count));
  endtask

  task wait_slice_idle(int unsigned slice);
    while (!env.mem[slice].idle()) env.wait_cycles(1);
  endtask

  function void expect_writes(line_addr_t line, int unsigned wanted, string what);
    int unsigned seen = env.mem[slice_of_line(line)].writes_of(line);
    if (seen != wanted)
      fail($sformatf(
           "%s: line %h written to memory %0d times, expected %0d", what, line, seen, wanted));
  endfunction

  task wait_done(lgn_tb_request request);
    while (!request.done) env.wait_cycles(1);
  endtask

  task expect_response(lgn_tb_request request, lgn_rsp_type_e rtype, string what);
    wait_done(request);
    if (request.dropped) fail($sformatf("%s: no response", what));
    else if (request.rtype != rtype)
      fail($sformatf("%s: %s, expected %s", what, request.rtype.name(), rtype.name()));
  endtask

  task read_counter(int unsigned slice, lgn_cnt_kind_e kind, int unsigned part,
                    output data_t value);
    env.regs.read_counter(slice, kind, part, value);
  endtask

  task expect_counter(int unsigned slice, lgn_cnt_kind_e kind, int unsigned part, longint wanted,
                      string what);
    data_t value;
    env.regs.read_counter(slice, kind, part, value);
    if (value != data_t'(wanted))
      fail($sformatf(
           "%s: slice %0d partition %0d %s counter %0d, expected %0d",
           what,
           slice,
           part,
           kind.name(),
           value,
           wanted
           ));
  endtask

  // Every event reaches its record within 16 cycles
  task settle();
    env.wait_cycles(20);
  endtask

  // RECORDS AND INTERRUPTS
  task expect_irq_status(data_t wanted_bits, data_t mask, string what);
    data_t value;
    env.regs.irq_status(value);
    if ((value & mask) != (wanted_bits & mask))
      fail($sformatf("%s: IRQ_STATUS %h, expected %h under mask %h", what, value, wanted_bits, mask
           ));
  endtask

  // The error line follows IRQ_STATUS bits 2 to 0 and their enables from a flop
  task expect_irq_error_line(bit wanted, string what);
    env.wait_cycles(2);
    if (env.apb_vif.irq_error !== wanted)
      fail($sformatf("%s: error interrupt %b, expected %b", what, env.apb_vif.irq_error, wanted));
  endtask

  task expect_irq_maint_line(bit wanted, string what);
    env.wait_cycles(2);
    if (env.apb_vif.irq_maint !== wanted)
      fail($sformatf(
           "%s: maintenance interrupt %b, expected %b", what, env.apb_vif.irq_maint, wanted));
  endtask
endclass

// Bit flips in every array, memory errors, request errors and the records
class lgn_test_ecc extends lgn_test_checked;
  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "ecc_single_bit_race": set_budget(40, 0, 200);
      "ecc_double_bit_partial_write": set_budget(40, 0, 200);
      "ecc_poison_flip": set_budget(12, 0, 200);
      "ecc_tag_double_busy", "ecc_tag_double_busy_alone": set_budget(12, 0, 400);
      "ecc_poison_refill": set_budget(24, 2, 400);
      "ecc_tag_double_occupancy": set_budget(24, 1, 200);
      "ecc_repl_parity": set_budget(48, 0, 200);
      "rand_poison_flips": set_budget(8 * 60 / 2, 0, 2000);
      "req_owed_saturation", "req_credit": set_budget(120, 0, 4000);
      "req_rsv_timeout": set_budget(120, 0, 4096 + 4000);
      "ecc_lbuf_victim_single_before", "ecc_lbuf_victim_double_before": set_budget(80, 0, 1000);
      "ecc_lbuf_victim_single_after", "ecc_lbuf_victim_double_after": set_budget(40, 0, 3000);
      "ecc_lbuf_request": set_budget(40, 0, 1000);
      "ecc_drain_over_quota": set_budget(40, 2, 4000);
      "ecc_stash_rresp": set_budget(120, 0, 4000);
      "ecc_tag_busy_long", "ecc_tag_busy_long_alone": set_budget(24, 1, 6000);
      "ecc_tag_busy_dirty", "ecc_tag_busy_dirty_alone": set_budget(48, 1, 1000);
      "ecc_tag_busy_failed_fill", "ecc_tag_busy_failed_fill_alone": set_budget(48, 0, 1000);
      "ecc_tag_busy_waiters": set_budget(64, 0, 1000);
      "ecc_tag_busy_walk": set_budget(24, 1, 2000);
      "ecc_tag_busy_scrub": set_budget(24, 1, 8 * env.sets + 2000);
      default: set_budget(40, 0, 1000);
    endcase
    env.wait_ready();
    env.regs.clear_all_records();
    if (variant.substr(0, 3) == "ecc_") env.regs.irq_enable(32'h7);
    case (variant)
      "ecc_single_bit_race": single_bit_race();
      "ecc_double_bit_partial_write": double_bit_partial_write();
      "ecc_poison_flip": poison_flip();
      "ecc_tag_double_busy": tag_double_busy();
      "ecc_tag_double_busy_alone": tag_double_busy_alone();
      "ecc_poison_refill": poison_refill();
      "ecc_tag_double_occupancy": tag_double_occupancy();
      "ecc_repl_parity": repl_parity();
      "rand_poison_flips": rand_poison_flips();
      "axi_rresp_fill": axi_rresp_fill();
      "axi_bresp": axi_bresp();
      "axi_stray_r": axi_stray_r();
      "axi_stray_b": axi_stray_b();
      "axi_rresp_twice": axi_rresp_twice();
      "axi_bresp_twice": axi_bresp_twice();
      "axi_stray_b_twice": axi_stray_b_twice();
      "axi_extra_r": axi_extra_r();
      "axi_early_r": axi_early_r();
      "axi_early_b": axi_early_b();
      "req_opcode": req_illegal(0);
      "req_cross": req_illegal(1);
      "req_part": req_illegal(2);
      "req_credit": req_credit();
      "req_owed_saturation": req_owed_saturation();
      "req_rsv_timeout": req_rsv_timeout();
      "record_all_slices": record_all_slices();
      "ecc_lbuf_victim_single_before": victim_flip_before(1'b0);
      "ecc_lbuf_victim_double_before": victim_flip_before(1'b1);
      "ecc_lbuf_victim_single_after": victim_flip_after(1'b0);
      "ecc_lbuf_victim_double_after": victim_flip_after(1'b1);
      "ecc_lbuf_request": buffer_request();
      "ecc_drain_over_quota": drain_over_quota();
      "ecc_stash_rresp": stash_rresp();
      "ecc_tag_busy_long": tag_busy_long(1'b0);
      "ecc_tag_busy_long_alone": tag_busy_long(1'b1);
      "ecc_tag_busy_dirty": tag_busy_dirty(1'b0);
      "ecc_tag_busy_dirty_alone": tag_busy_dirty(1'b1);
      "ecc_tag_busy_waiters": tag_busy_waiters();
      "ecc_tag_busy_failed_fill": tag_busy_failed_fill(1'b0);
      "ecc_tag_busy_failed_fill_alone": tag_busy_failed_fill(1'b1);
      "ecc_tag_busy_walk": tag_busy_walk();
      "ecc_tag_busy_scrub": tag_busy_scrub();
      default: fail($sformatf("unknown error test %s", variant));
    endcase
    read_back_all();
  endtask

  // DATA ARRAY
  // DR-5: a read meets a correctable word in beat 0 and a partial write into that word
  // follows a cycle later; the correction must not restore the old bytes
  task single_bit_race();
    int unsigned delays[6] = '{1, 1, 0, 1, 2, 1};
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned set = 30 + round;
      line_addr_t line = env.line_in(1, set, 0);
      lgn_tb_request reader;
      lgn_tb_request writer;
      fill_set(0, 1, set, 1, 0, round % 2);
      env.regs.clear_record(1, 1);
      flip_data(1, set, 0, 0, 1, 5 + 9 * round);
      env.wait_cycles(2);
      reader = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      writer = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 3, 0);
      env.port[0].send(reader);
      env.wait_cycles(delays[round]);
      env.port[1].send(writer);
      expect_response(reader, RSP_DATA, "racing read");
      expect_response(writer, RSP_ACK, "racing write");
      read_expect(2, line, 1'b1, "line after the race");
      settle();
      env.regs.check_record(1, 1, $sformatf("round %0d correctable record", round),
                            int'(ERR_DATA_CE), 1, data_info(set, 0, 0, 1), 0);
    end
  endtask

  // A partial write into a word with a double-bit error keeps it poisoned
  task double_bit_partial_write();
    int unsigned set = 50;
    line_addr_t line = env.line_in(2, set, 0);
    lgn_tb_request request;
    fill_set(0, 2, set, 1, 0, 1'b1);
    flip_data(2, set, 0, 0, 0, 3);
    flip_data(2, set, 0, 0, 0, 9);
    env.model.poison_word(line, 0);
    env.wait_cycles(2);
    env.port[0].execute(lgn_tb_request::make_write(lgn_env::addr_of(line, 2), 3, 0));
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("beat with a partly written double-bit word is not poisoned");
    settle();
    env.regs.check_record(2, 2, "uncorrectable record after the partial write", int'(ERR_DATA_UE),
                          1, data_info(set, 0, 0, 0), 0);
    env.regs.check_record(1, 2, "correctable record", -1, 0);

    env.port[0].execute(lgn_tb_request::make_write(lgn_env::addr_of(line, 0), 7, 0));
    read(1, line, 0, request);
    if (request.rpoison[0])
      fail("beat still poisoned after all eight bytes of the word were written");
    settle();
    env.regs.check_record(2, 2, "uncorrectable record after the word was rewritten",
                          int'(ERR_DATA_UE), 1);

    // A double-bit word of a dirty line leaves with WUSER set: fifteen more lines age it to
    // HG 15 and the next miss evicts it
    flip_data(2, set, 0, 1, 2, 0);
    flip_data(2, set, 0, 1, 2, 40);
    env.model.poison_word(line, 6);
    env.wait_cycles(2);
    fill_set(0, 2, set, NUM_WAYS, 0, 1'b0, 1);
    expect_writes(line, 1, "dirty line with a double-bit word");
    memory_matches(line, "written-back line with a double-bit word");
  endtask

  // SR-4: a poisoned word with one more flipped bit still reads as uncorrectable
  task poison_flip();
    int unsigned set = 51;
    line_addr_t line = env.line_in(3, set, 0);
    lgn_tb_request request;
    fill_set(0, 3, set, 1, 0, 1'b0);
    request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
    request.beat_poison[0] = 1;
    env.port[0].execute(request);
    settle();
    env.regs.check_record(2, 3, "uncorrectable record after a poisoned write", -1, 0);

    flip_data(3, set, 0, 0, 0, 0);
    flip_data(3, set, 0, 0, 3, 70);
    env.wait_cycles(2);
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("poisoned beat with one flipped bit read as clean");
    if (request.rpoison[1]) fail("clean beat read as poisoned");
    settle();
    env.regs.check_record(2, 3, "uncorrectable record", int'(ERR_DATA_UE), 1, data_info(set, 0, 0, 0
                          ), 0);
    env.regs.check_record(1, 3, "correctable record", -1, 0);

    flip_data(3, set, 0, 1, 2, 17);
    env.wait_cycles(2);
    read(1, line, 0, request);
    settle();
    env.regs.check_record(1, 3, "correctable record of the clean beat", int'(ERR_DATA_CE), 1,
                          data_info(set, 0, 1, 2), 0);
    env.regs.check_record(2, 3, "uncorrectable record after the second read", int'(ERR_DATA_UE), 2);
  endtask

  // TAG ARRAY
  // DR-7: a double-bit error on the tag entry of a way whose fill is in flight
  task tag_double_busy();
    int unsigned set = 77;
    line_addr_t line = env.line_in(4, set, 0);
    lgn_tb_request writer;
    lgn_tb_request other;
    lgn_tb_request request;
    int unsigned reads_before = env.mem[4].reads;
    env.mem[4].hold_reads = 1;
    writer = lgn_tb_request::make_write(lgn_env::addr_of(line, 12), 9, 0);
    env.port[0].send(writer);
    while (env.mem[4].reads == reads_before) env.wait_cycles(1);
    env.wait_cycles(5);

    flip_tag(4, set, 0, 0);
    flip_tag(4, set, 0, 3);
    env.wait_cycles(2);

    // A miss to another line of the set reads the row while way 0 is still busy
    other = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(4, set, 1)), 63, 0);
    env.port[1].send(other);
    while (env.mem[4].reads < reads_before + 2) env.wait_cycles(1);
    settle();
    env.regs.check_record(2, 4, "uncorrectable record", int'(ERR_TAG_UE), 1, way_info(set, 0), 0);
    env.mem[4].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose tag entry failed while busy");
    expect_response(other, RSP_DATA, "read beside it");
    wait_slice_idle(4);
    read_expect(2, line, 1'b1, "line whose busy tag entry was rebuilt");
    expect_counter(4, CNT_OCC, 0, 2, "occupancy");
  endtask

  // The same error while no lookup of the set comes before the fill ends. The entry must
  // still be rebuilt from the allocation, so the written bytes survive and the line hits.
  // Whether the bad row is read before the install rewrites it is not visible at the
  // ports, so the record may stay empty or hold the one ERR_TAG_UE.
  task tag_double_busy_alone();
    int unsigned set = 78;
    line_addr_t line = env.line_in(4, set, 0);
    lgn_tb_request writer;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    int unsigned reads_before = env.mem[4].reads;
    env.mem[4].hold_reads = 1;
    writer = lgn_tb_request::make_write(lgn_env::addr_of(line, 12), 9, 0);
    env.port[0].send(writer);
    while (env.mem[4].reads == reads_before) env.wait_cycles(1);
    env.wait_cycles(5);

    flip_tag(4, set, 0, 0);
    flip_tag(4, set, 0, 3);
    env.wait_cycles(2);
    env.mem[4].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose tag entry failed while busy");
    wait_slice_idle(4);

    read_expect(2, line, 1'b1, "line whose busy tag entry failed with no lookup");
    settle();
    env.regs.read_record(2, 4, valid, code, count, info);
    if (valid && (code != ERR_TAG_UE || count != 1 || info != 52'(way_info(set, 0))))
      fail($sformatf(
           "uncorrectable record holds code %0d count %0d info %h, expected at most one ERR_TAG_UE of way 0",
           code,
           count,
           info
           ));
    expect_counter(4, CNT_OCC, 0, 1, "occupancy");
  endtask

  // DR-8: double-bit errors on a valid way and on an invalid way, then a drain
  task tag_double_occupancy();
    int unsigned set = 90;
    bit slverr;
    lgn_tb_request request;
    data_t value;
    fill_set(0, 5, set, 4, 3, 1'b0);
    flip_tag(5, set, 1, 2);
    flip_tag(5, set, 1, 5);
    flip_tag(5, set, 9, 2);
    flip_tag(5, set, 9, 5);
    env.wait_cycles(2);

    // The hit on way 0 reads the row and rewrites both entries invalid
    read_expect(1, env.line_in(5, set, 0), 1'b1, "line of way 0", 3);
    settle();
    env.regs.check_record(2, 5, "uncorrectable record", int'(ERR_TAG_UE), 1, way_info(set, 1), 0);
    expect_counter(5, CNT_OCC, 3, 3, "occupancy after the valid way was lost");
    expect_counter(5, CNT_OCC, 0, 0, "occupancy of the stale owner");
    read_expect(1, env.line_in(5, set, 1), 1'b0, "line of the lost way", 3);
    for (int unsigned k = 0; k < 4; k++)
      read_expect(1, env.line_in(5, set, k), 1'b1, "line after the refill", 3);
    expect_counter(5, CNT_OCC, 3, 4, "occupancy after the refill");
    expect_counter(5, CNT_OCC, 0, 0, "occupancy of the stale owner after the refill");
    expect_counter(5, CNT_MISS, 3, 5, "misses");
    expect_counter(5, CNT_HIT, 3, 5, "hits");

    // A drain to quota 1 must end with the occupancy at the quota
    env.regs.clear_record(2, 5);
    env.regs.set_quota(3, 1, slverr);
    env.regs.end_interval();
    begin
      longint start = env.cycle;
      do begin
        read_counter(5, CNT_OCC, 3, value);
        if (env.cycle - start > env.regs.maint_limit()) begin
          fail($sformatf("drain of partition 3 left occupancy %0d over quota 1", value));
          break;
        end
      end while (value > 1);
    end
    settle();
    env.regs.check_record(2, 5, "record after the drain", -1, 0);
    expect_counter(5, CNT_OCC, 0, 0, "occupancy of the stale owner after the drain");
  endtask

  // POISON THROUGH MEMORY
  // Memory keeps one poison bit per beat. A line written back with one poisoned word
  // comes back from memory with its whole beat poisoned, so writing that word clean
  // leaves the beat poisoned until every word of it has been written clean.
  task poison_refill();
    int unsigned slice = 1;
    line_addr_t line = env.line_in(slice, 60, 0);
    line_addr_t filled = env.line_in(slice, 61, 0);
    lgn_tb_request request;
    bit slverr;

    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 7, 0);
    request.beat_poison[0] = 1'b1;
    env.port[0].execute(request);
    read(1, line, 0, request);
    if (!request.rpoison[0] || request.rpoison[1])
      fail($sformatf(
           "line with one poisoned word read with poison %0b %0b, expected 1 0",
           request.rpoison[0],
           request.rpoison[1]
           ));

    env.regs.maintenance(MT_OP_INVAL, MT_SCOPE_ADDR, 0, lgn_env::addr_of(line),
                         env.regs.maint_limit(), slverr);
    if (slverr) fail("invalidate by address refused");
    expect_writes(line, 1, "invalidated line with a poisoned word");
    if (!env.image.beat_poisoned(line, 0)) fail("write-back of a poisoned word without WUSER");

    // Refill, then write the poisoned word clean
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("refilled beat with RUSER read as clean");
    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 7, 0);
    env.port[0].execute(request);
    read(1, line, 0, request);
    if (!request.rpoison[0])
      fail("refilled beat read as clean after one of its four poisoned words was written");
    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 0), 31, 0);
    env.port[0].execute(request);
    read(1, line, 0, request);
    if (request.rpoison[0]) fail("beat read as poisoned after all of it was written clean");

    // A fill with RUSER on beat 1 only
    env.image.poison_beat(filled, 1, 1'b1);
    read(2, filled, 0, request);
    if (request.rpoison[0] || !request.rpoison[1])
      fail($sformatf(
           "fill with RUSER on beat 1 read with poison %0b %0b, expected 0 1",
           request.rpoison[0],
           request.rpoison[1]
           ));
    request = lgn_tb_request::make_write(lgn_env::addr_of(filled, 32), 7, 0);
    env.port[0].execute(request);
    read(2, filled, 0, request);
    if (!request.rpoison[1]) fail("beat 1 read as clean after one of its words was written");
  endtask

  // REPLACEMENT ARRAY
  // A parity error makes the lookup take the safe victim, the lowest eligible valid way,
  // where the normal choice would be way 5; the set then restarts with HG 0
  task repl_parity();
    int unsigned slice = 6;
    int unsigned set = 40;
    lgn_tb_request request;
    line_addr_t evicted;

    fill_set(0, slice, set, NUM_WAYS, 0, 1'b1);
    // Hit every way but 5 in order, so that way 5 alone holds HG 15
    for (int unsigned way = 0; way < NUM_WAYS; way++)
      if (way != 5) read_expect(1, env.line_in(slice, set, way), 1'b1, "line of the full set");

    flip_repl(slice, set, 9 * 10 + 9);
    env.wait_cycles(2);
    write(2, env.line_in(slice, set, 16), 0, request);
    wait_slice_idle(slice);
    evicted = env.mem[slice].last_aw_line;
    if (env.mem[slice].writes_of(env.line_in(slice, set, 0)) != 1)
      fail($sformatf(
           "parity miss wrote back line %h, expected the line of way 0 (%h)",
           evicted,
           env.line_in(
               slice, set, 0
           )
           ));
    settle();
    env.regs.check_record(1, slice, "correctable record", int'(ERR_REPL_PARITY), 1, way_info(set, 9
                          ), 0);

    // Rebuilt with HG 0 and aged once by that lookup: ways 1 to 15 tie, lowest way wins
    write(2, env.line_in(slice, set, 17), 0, request);
    wait_slice_idle(slice);
    if (env.mem[slice].writes_of(env.line_in(slice, set, 1)) != 1)
      fail($sformatf(
           "miss after the rebuild wrote back line %h, expected the line of way 1",
           env.mem[slice].last_aw_line
           ));
    read_expect(3, env.line_in(slice, set, 5), 1'b1, "line of way 5 after the rebuild");
    settle();
    env.regs.check_record(1, slice, "correctable record after the rebuild", int'(ERR_REPL_PARITY),
                          1);
  endtask

  // RANDOM
  // Single-bit flips in every array under random traffic with poisoned beats from the
  // requesters and from RUSER; no row is flipped twice, so every flip stays correctable
  task rand_poison_flips();
    lgn_traffic_cfg cfg = new();
    bit flipped[string];
    int unsigned flips = 0;
    bit traffic_done = 0;
    cfg.requests_per_port = 60;
    cfg.conflict_sets = 4;
    cfg.conflict_tags = 24;
    cfg.parts = '{0, 1, 2, 3};
    cfg.poison_percent = 10;
    env.full_flush_at_end = 1;
    foreach (env.mem[slice]) env.mem[slice].rpoison_percent = 2;
    fork
      begin
        env.random_traffic(cfg);
        traffic_done = 1;
      end
      while (!traffic_done) begin
        int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
        int unsigned kind = lgn_random::range(0, 3);
        int unsigned bank = 0;
        int unsigned row;
        int unsigned bit_index;
        string key;
        env.wait_cycles(lgn_random::range(20, 60));
        case (kind)
          0: begin
            row = cfg.conflict_set_base + lgn_random::range(0, cfg.conflict_sets - 1);
            bit_index = lgn_random::range(0, NUM_WAYS * tag_entry_width() - 1);
          end
          1: begin
            row = cfg.conflict_set_base + lgn_random::range(0, cfg.conflict_sets - 1);
            bit_index = lgn_random::range(0, 227);
          end
          2: begin
            int unsigned set = cfg.conflict_set_base + lgn_random::range(0, cfg.conflict_sets - 1);
            bank = 2 * lgn_random::range(0, 1) + set % 2;
            row = (set / 2) * NUM_WAYS + lgn_random::range(0, NUM_WAYS - 1);
            bit_index = lgn_random::range(0, 4 * 72 - 1);
          end
          default: begin
            bank = lgn_random::range(0, 3);
            row = lgn_random::range(0, 63);
            bit_index = lgn_random::range(0, 326);
          end
        endcase
        key = $sformatf("%0d.%0d.%0d.%0d", slice, kind, bank, row);
        if (flipped.exists(key)) continue;
        flipped[key] = 1'b1;
        env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::ram_kind_e'(kind), bank), row,
                 bit_index);
        flips++;
      end
    join
    foreach (env.mem[slice]) env.mem[slice].rpoison_percent = 0;
    lgn_report::info($sformatf("%0d bit flips", flips));
  endtask

  // MEMORY ERRORS
  // RRESP errors on a fill for an allocation (read and partial write) and on a read
  // without allocation (partition 7 at quota 0)
  task axi_rresp_fill();
    int unsigned slice = 3;
    line_addr_t line = env.line_in(slice, 70, 0);
    lgn_tb_request request;
    bit slverr;

    env.mem[slice].error_next_reads = 1;
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(request);
    expect_response(request, RSP_ERROR, "read whose fill failed");
    settle();
    env.regs.check_record(2, slice, "record after a failed read fill", int'(ERR_AXI_RRESP), 1,
                          longint'(lgn_env::addr_of(line)), 0);
    expect_counter(slice, CNT_OCC, 0, 0, "occupancy after a failed fill");
    read_expect(1, line, 1'b0, "line whose fill failed");
    expect_counter(slice, CNT_OCC, 0, 1, "occupancy after the second fill");

    env.regs.clear_record(2, slice);
    line = env.line_in(slice, 71, 0);
    env.mem[slice].error_next_reads = 1;
    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 4), 20, 0);
    env.port[0].send(request);
    expect_response(request, RSP_ERROR, "partial write whose fill failed");
    settle();
    env.regs.check_record(2, slice, "record after a failed write fill", int'(ERR_AXI_RRESP), 1,
                          longint'(lgn_env::addr_of(line)), 0);
    read_expect(1, line, 1'b0, "line of the failed partial write");

    env.regs.clear_record(2, slice);
    env.regs.set_quota(7, 0, slverr);
    env.regs.end_interval();
    line = env.line_in(slice, 72, 0);
    env.mem[slice].error_next_reads = 1;
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 7);
    env.port[0].send(request);
    expect_response(request, RSP_ERROR, "read without allocation whose fill failed");
    settle();
    env.regs.check_record(2, slice, "record after a failed read without allocation",
                          int'(ERR_AXI_RRESP), 1, longint'(lgn_env::addr_of(line)), 0);
    expect_counter(slice, CNT_OCC, 7, 0, "occupancy of partition 7");
  endtask

  // BRESP errors on a write without allocation and on a victim write-back
  task axi_bresp();
    int unsigned slice = 4;
    int unsigned set = 73;
    line_addr_t line = env.line_in(slice, 74, 0);
    lgn_tb_request request;

    env.mem[slice].error_next_writes = 1;
    request = lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(request);
    expect_response(request, RSP_ERROR, "STASH without allocation whose write failed");
    settle();
    env.regs.check_record(2, slice, "record after a failed write", int'(ERR_AXI_BRESP), 1,
                          longint'(lgn_env::addr_of(line)), 0);

    // Sixteen dirty lines inserted in order: way 0 holds the largest HG and is the victim
    fill_set(0, slice, set, NUM_WAYS, 0, 1'b1);
    env.regs.clear_record(2, slice);
    env.mem[slice].error_next_writes = 1;
    read(1, env.line_in(slice, set, 16), 0, request);
    wait_slice_idle(slice);
    settle();
    env.regs.check_record(2, slice, "record after a failed write-back", int'(ERR_AXI_BRESP), 1,
                          longint'(lgn_env::addr_of(env.line_in(slice, set, 0))), 0);
    read_expect(2, env.line_in(slice, set, 0), 1'b0, "line whose write-back failed");
  endtask

  // Two stray R beats with an idle ID are two events
  task axi_stray_r();
    int unsigned slice = 5;
    int unsigned id = env.mem[slice].quiet_id();
    longint start = env.cycle;
    lgn_tb_request request;
    env.mem[slice].stray_read(id, 2);
    while (env.mem[slice].stray_r_beats < 2) begin
      env.wait_cycles(1);
      if (env.cycle - start > 1000) begin
        fail("stray R beats not taken within 1000 cycles");
        break;
      end
    end
    settle();
    env.regs.check_record(2, slice, "record after two stray R beats", int'(ERR_AXI_STRAY_R), 2,
                          longint'(id), 1);
    read_expect(0, env.line_in(slice, 10, 0), 1'b0, "read after the stray beats");
  endtask

  task axi_stray_b();
    int unsigned slice = 6;
    int unsigned id = env.mem[slice].quiet_id();
    longint start = env.cycle;
    env.mem[slice].stray_write_response(id);
    while (env.mem[slice].stray_b_taken < 1) begin
      env.wait_cycles(1);
      if (env.cycle - start > 1000) begin
        fail("stray B not taken within 1000 cycles");
        break;
      end
    end
    settle();
    env.regs.check_record(2, slice, "record after a stray B", int'(ERR_AXI_STRAY_B), 1,
                          longint'(id), 0);
  endtask

  // Two events of one AXI kind in one slice a cycle or two apart are both counted
  task axi_rresp_twice();
    int unsigned slice = 3;
    line_addr_t lines[2];
    lgn_tb_request requests[2];
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    int unsigned reads_before = env.mem[slice].reads;
    lines[0] = env.line_in(slice, 80, 0);
    lines[1] = env.line_in(slice, 81, 0);
    env.mem[slice].hold_reads = 1;
    env.mem[slice].error_next_reads = 2;
    foreach (requests[index]) begin
      requests[index] = lgn_tb_request::make_read(lgn_env::addr_of(lines[index]), 63, 0);
      env.port[index].send(requests[index]);
    end
    while (env.mem[slice].reads < reads_before + 2) env.wait_cycles(1);
    env.wait_cycles(env.mem[slice].latency_max);

    // Both bursts are due, so their four beats follow each other
    env.mem[slice].hold_reads = 0;
    foreach (requests[index]) expect_response(requests[index], RSP_ERROR, "read whose fill failed");
    settle();
    env.regs.read_record(2, slice, valid, code, count, info);
    if (!valid || code != ERR_AXI_RRESP || count != 2 || (info != lgn_env::addr_of(
            lines[0]
        ) && info != lgn_env::addr_of(
            lines[1]
        )))
      fail($sformatf(
           "record after two failed fills: valid %0b code %0d count %0d info %h, expected two ERR_AXI_RRESP",
           valid,
           code,
           count,
           info
           ));
  endtask

  task axi_bresp_twice();
    int unsigned slice = 4;
    line_addr_t lines[2];
    lgn_tb_request requests[2];
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    lines[0] = env.line_in(slice, 82, 0);
    lines[1] = env.line_in(slice, 83, 0);
    env.mem[slice].b_valid_percent = 0;
    env.mem[slice].error_next_writes = 2;
    foreach (requests[index]) begin
      requests[index] = lgn_tb_request::make_stash(lgn_env::addr_of(lines[index]), 63, 0);
      env.port[index].send(requests[index]);
    end
    while (env.mem[slice].b_queue.size() < 2) env.wait_cycles(1);
    env.wait_cycles(env.mem[slice].write_latency_max);

    // Both responses are due, so they follow each other
    env.mem[slice].b_valid_percent = 100;
    foreach (requests[index])
      expect_response(requests[index], RSP_ERROR, "STASH without allocation whose write failed");
    settle();
    env.regs.read_record(2, slice, valid, code, count, info);
    if (!valid || code != ERR_AXI_BRESP || count != 2 || (info != lgn_env::addr_of(
            lines[0]
        ) && info != lgn_env::addr_of(
            lines[1]
        )))
      fail($sformatf(
           "record after two failed writes: valid %0b code %0d count %0d info %h, expected two ERR_AXI_BRESP",
           valid,
           code,
           count,
           info
           ));
  endtask

  task axi_stray_b_twice();
    int unsigned slice = 6;
    int unsigned ids[2];
    longint start = env.cycle;
    ids[0] = env.mem[slice].quiet_id();
    env.mem[slice].stray_write_response(ids[0]);
    ids[1] = env.mem[slice].quiet_id();
    env.mem[slice].stray_write_response(ids[1]);
    while (env.mem[slice].stray_b_taken < 2) begin
      env.wait_cycles(1);
      if (env.cycle - start > 1000) begin
        fail("two stray B not taken within 1000 cycles");
        break;
      end
    end
    settle();
    env.regs.check_record(2, slice, "record after two stray B", int'(ERR_AXI_STRAY_B), 2, -1, 1);
  endtask

  // A third R beat after a complete fill
  task axi_extra_r();
    int unsigned slice = 2;
    line_addr_t line = env.line_in(slice, 11, 0);
    lgn_tb_request request;
    env.mem[slice].extra_beat_percent = 100;
    read(0, line, 0, request);
    env.mem[slice].extra_beat_percent = 0;
    while (env.mem[slice].stray_r_beats < 1) env.wait_cycles(1);
    settle();
    env.regs.check_record(2, slice, "record after a beat past the burst", int'(ERR_AXI_STRAY_R), 1,
                          longint'(env.mem[slice].last_ar_id), 0);
    read_expect(1, line, 1'b1, "line after the extra beat");
  endtask

  // DR-10: an R beat with the ID of an AR that has not yet had its handshake
  task axi_early_r();
    int unsigned slice = 6;
    line_addr_t line = env.line_in(slice, 12, 0);
    lgn_tb_request request;
    int unsigned id;
    env.mem[slice].ar_ready_percent = 0;
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[0].send(request);
    while (!env.mem[slice].vif.ar_valid) env.wait_cycles(1);
    id = env.mem[slice].vif.ar.id;
    if (!env.mem[slice].early_read()) fail("could not place an R beat before the AR handshake");
    env.mem[slice].ar_ready_percent = 100;
    expect_response(request, RSP_DATA, "read whose ID had an early R beat");
    settle();
    env.regs.check_record(2, slice, "record after an early R beat", int'(ERR_AXI_STRAY_R), 1,
                          longint'(id), 0);
  endtask

  // DR-10: a B for a write-back before its W beats; a read of the evicted line right after
  // must still see the dirty data
  task axi_early_b();
    int unsigned slice = 7;
    int unsigned set = 13;
    line_addr_t victim = env.line_in(slice, set, 0);
    lgn_tb_request request;
    lgn_tb_request reader;
    int id;
    fill_set(0, slice, set, NUM_WAYS, 0, 1'b1);
    env.mem[slice].w_ready_percent = 0;
    request = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 16)), 63, 0);
    env.port[0].send(request);
    while (env.mem[slice].write_queue.size() == 0) env.wait_cycles(1);
    id = int'(env.mem[slice].write_queue[0].id);
    if (!env.mem[slice].early_write_response()) fail("could not place a B before the W beats");
    env.mem[slice].w_ready_percent = 100;
    while (env.mem[slice].stray_b_taken < 1) env.wait_cycles(1);
    reader = lgn_tb_request::make_read(lgn_env::addr_of(victim), 63, 0);
    env.port[1].send(reader);
    expect_response(reader, RSP_DATA, "read of the line under write-back");
    expect_response(request, RSP_DATA, "read that evicted it");
    settle();
    env.regs.check_record(2, slice, "record after an early B", int'(ERR_AXI_STRAY_B), 1,
                          longint'(id), 0);
  endtask

  // REQUEST ERRORS
  // kind 0 opcode, 1 crossing, 2 partition; the second request of each kind also breaks
  // every later rule, which must not change the logged code
  task req_illegal(int unsigned kind);
    lgn_err_code_e codes[3] = '{ERR_REQ_OPCODE, ERR_REQ_CROSS, ERR_REQ_PART};
    data_t irq_bits = 32'h1;
    env.regs.irq_enable(irq_bits);
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned slice = 3 + round;
      line_addr_t line = env.line_in(slice, 20 + round, 0);
      lgn_tb_request request;
      request = lgn_tb_request::make_write(lgn_env::addr_of(line, 20), 40, 1);
      case (kind)
        0: request.opcode = 4'(3 + 9 * round);
        1: request.addr[5:0] = 6'd30;
        default: request.part = 16 + 200 * round;
      endcase
      if (round == 1) begin
        if (kind < 1) request.addr[5:0] = 6'd30;
        if (kind < 2) request.part = 99;
        request.force_credited = 1;
      end
      env.port[round].send(request);
      expect_response(request, RSP_ERROR, "illegal request");
      settle();
      env.regs.check_record(0, 0, $sformatf("request record, round %0d", round), int'(codes[kind]),
                            1, longint'(request.addr), 0, int'(slice));
      expect_irq_status(irq_bits, 32'hF, "interrupt status");
      expect_irq_error_line(1'b1, "error interrupt after an illegal request");
      env.regs.clear_record(0, 0);
      env.regs.irq_clear(irq_bits);
      expect_irq_error_line(1'b0, "error interrupt after the clear");
      read_expect(round, line, 1'b0, "legal read after the illegal request", 1);
    end
    env.regs.check_record(0, 0, "request record after legal traffic", -1, 0);
  endtask

  // Keep the read trackers of slice 2 busy behind held fills until some port is retried
  lgn_tb_request flood[$];

  task fill_slice_two();
    int unsigned retried = 0;
    longint start = env.cycle;
    env.mem[2].hold_reads = 1;
    for (int unsigned index = 0; index < 84; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(2, 200 + index / 4, index % 4)), 63, 0
      );
      env.port[index%7].send(request);
      flood.push_back(request);
    end
    while (retried == 0) begin
      env.wait_cycles(1);
      retried = 0;
      for (int unsigned port = 0; port < 7; port++) retried += env.port[port].retried;
      if (env.cycle - start > 4000) begin
        fail("84 held reads to slice 2 drew no RETRY");
        return;
      end
    end
  endtask

  // A credited request without a reservation is refused and cancels one owed credit
  task req_credit();
    lgn_tb_request request;
    line_addr_t line = env.line_in(2, 400, 0);
    env.port[7].ignore_grants = 1;
    fill_slice_two();
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    request.check = 0;
    env.port[7].send(request);
    while (env.port[7].retried == 0) env.wait_cycles(1);
    env.regs.clear_record(0, 0);

    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    request.force_credited = 1;
    env.port[7].send(request);
    expect_response(request, RSP_ERROR, "credited request without a reservation");
    settle();
    env.regs.check_record(0, 0, "request record", int'(ERR_REQ_CREDIT), 1, longint'(request.addr),
                          0, 2);
    env.mem[2].hold_reads = 0;
    foreach (flood[index]) expect_response(flood[index], RSP_DATA, "held read");
    if (env.port[7].grants != 0)
      fail($sformatf("port 7 got %0d grants for a credit it cancelled", env.port[7].grants));
  endtask

  // The owed count of one port, slice and class stops at 256
  task req_owed_saturation();
    lgn_tb_request sent [$];
    lgn_tb_request last;
    env.port[7].ignore_grants   = 1;
    env.port[7].hold_while_owed = 0;
    fill_slice_two();
    env.regs.clear_record(0, 0);
    for (int unsigned index = 0; index < 260; index++) begin
      last = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(2, 300 + index / 4, index % 4)),
                                       63, 0);
      last.check = 0;
      env.port[7].send(last);
      sent.push_back(last);
    end
    foreach (sent[index]) wait_done(sent[index]);
    settle();
    if (env.port[7].retried != 260)
      fail($sformatf("port 7 was retried %0d times, expected 260", env.port[7].retried));
    env.regs.check_record(0, 0, "request record", int'(ERR_REQ_OWED_SAT), 4, 7, 1, 2);

    // Reset clears every credit and reservation, and the records
    env.mem[2].hold_reads = 0;
    env.reset_dut(4);
    env.wait_ready();
    env.regs.check_record(0, 0, "request record after reset", -1, 0);
    read_expect(0, env.line_in(2, 200, 0), 1'b0, "read after the reset");
  endtask

  // A reservation unused for 4096 cycles returns to the pool and is logged once
  task req_rsv_timeout();
    lgn_tb_request request;
    longint granted;
    env.port[7].ignore_grants = 1;
    fill_slice_two();
    request = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(2, 400, 0)), 63, 0);
    request.check = 0;
    env.port[7].send(request);
    while (env.port[7].retried == 0) env.wait_cycles(1);
    env.regs.clear_record(0, 0);
    env.mem[2].hold_reads = 0;
    while (env.port[7].grants == 0) env.wait_cycles(1);
    granted = env.cycle;
    foreach (flood[index]) expect_response(flood[index], RSP_DATA, "held read");
    while (env.cycle < granted + RSV_TIMEOUT - 100) env.wait_cycles(1);
    env.regs.check_record(0, 0, "request record before the time-out", -1, 0);
    while (env.cycle < granted + RSV_TIMEOUT + 40) env.wait_cycles(1);
    env.regs.check_record(0, 0, "request record after the time-out", int'(ERR_REQ_RSV_TIMEOUT), 1,
                          7, 0, 2);
    read_expect(0, env.line_in(2, 401, 0), 1'b0, "read after the time-out");
  endtask

  // RECORDS
  // Eight ports send an illegal request each to their own slice in one cycle; slice 0's is
  // captured. Then a stray B reaches every slice in one cycle.
  task record_all_slices();
    lgn_tb_request requests[NUM_SLICES];
    int unsigned ids[NUM_SLICES];
    env.regs.irq_enable(32'h7);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      requests[slice] =
          lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, 33, 0), 8), 7, 0);
      requests[slice].opcode = 4'(4 + slice);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) env.port[slice].send(requests[slice]);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      expect_response(requests[slice], RSP_ERROR, "illegal request");
    foreach (requests[slice])
      if (requests[slice].accept_cycle != requests[0].accept_cycle)
        fail("the eight illegal requests were not accepted in one cycle");
    settle();
    env.regs.check_record(0, 0, "request record", int'(ERR_REQ_OPCODE), 8,
                          longint'(requests[0].addr), 1, 0);
    expect_irq_status(32'h1, 32'hF, "interrupt status after the request errors");
    expect_irq_error_line(1'b1, "error interrupt");

    foreach (env.mem[slice]) ids[slice] = env.mem[slice].quiet_id();
    foreach (env.mem[slice]) env.mem[slice].stray_write_response(ids[slice]);
    foreach (env.mem[slice]) while (env.mem[slice].stray_b_taken == 0) env.wait_cycles(1);
    settle();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      env.regs.check_record(2, slice, $sformatf("uncorrectable record of slice %0d", slice),
                            int'(ERR_AXI_STRAY_B), 1, longint'(ids[slice]), 0);
      env.regs.check_record(1, slice, $sformatf("correctable record of slice %0d", slice), -1, 0);
    end
    expect_irq_status(32'h5, 32'hF, "interrupt status after the stray B");
    env.regs.clear_all_records();
    env.regs.irq_clear(32'hF);
    expect_irq_status(32'h0, 32'hF, "interrupt status after the clear");
    expect_irq_error_line(1'b0, "error interrupt after the clear");
  endtask
  // LINE BUFFER
  function void flip_buffer(int unsigned slice, int unsigned tracker, int unsigned bank,
                            int unsigned word, int unsigned bit_index);
    int unsigned position = (word < 4) ? word * 72 + bit_index : 288 + bit_index;
    env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_LBUF, bank), tracker, position);
  endfunction

  // Word 4 is the strobe word, kind 1 the victim line
  static function longint buffer_info(int unsigned tracker, int unsigned kind, int unsigned beat,
                                      int unsigned word);
    return longint'(tracker) | longint'(kind << 6) | longint'(beat << 7) | longint'(word << 8);
  endfunction

  // IRQ_STATUS bits 2 to 0 and the error line, then clear the bits
  task expect_error_irq(data_t bits, string what);
    expect_irq_status(bits, 32'h7, what);
    expect_irq_error_line(1'b1, what);
    env.regs.irq_clear(32'h7);
    expect_irq_error_line(1'b0, {what, ", after the clear"});
  endtask

  // Record holds a first event of the given code and info and at least some events
  task expect_record_at_least(int unsigned which, int unsigned slice, string what,
                              lgn_err_code_e code, longint info, int unsigned least,
                              output int unsigned count);
    bit valid;
    lgn_err_code_e seen;
    logic [51:0] seen_info;
    env.regs.read_record(which, slice, valid, seen, count, seen_info);
    if (!valid || seen != code || seen_info != 52'(info) || count < least)
      fail($sformatf(
           "%s: valid %0b code %0d count %0d info %h, expected %s with info %h and at least %0d events",
           what,
           valid,
           seen,
           count,
           seen_info,
           code.name(),
           52'(info),
           least
           ));
  endtask

  // A dirty victim in set `set` of its slice, evicted by a read miss. Sixteen dirty lines
  // written in order leave way 0 with the largest HG, so way 0 is the victim. The victim
  // line sits in the line buffer of the miss's tracker, told by the AR of its fill.
  task evict_dirty(int unsigned port, int unsigned slice, int unsigned set,
                   output int unsigned tracker);
    lgn_tb_request evictor;
    int unsigned reads_before = env.mem[slice].reads;
    evictor = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, NUM_WAYS)), 63,
                                        0);
    env.port[port].send(evictor);
    while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    tracker = env.mem[slice].last_ar_id;
    expect_response(evictor, RSP_DATA, "read that evicted a dirty line");
  endtask

  // Read the victim line under write-back, which must be served from the line buffer
  task read_victim(int unsigned port, line_addr_t victim, bit poisoned, string what);
    lgn_tb_request request;
    int unsigned   slice = slice_of_line(victim);
    int unsigned   fills_before = env.mem[slice].reads_of(victim);
    read(port, victim, 0, request);
    if (env.mem[slice].reads_of(victim) != fills_before)
      fail($sformatf("%s: the line under write-back was filled from memory", what));
    if (request.rpoison[0] || request.rpoison[1] != poisoned)
      fail($sformatf(
           "%s: poison %0b %0b, expected 0 %0b", what, request.rpoison[0], request.rpoison[1],
           poisoned
           ));
  endtask

  // FLIP BEFORE THE WRITE-BACK READS ITS VICTIM LINE
  // AW and W are stalled while three dirty victims of other sets are chosen ahead of this
  // one. W beats follow AW order, and the first AW stays on the channel, so the master
  // cannot read the last victim line for W until the stall ends. The flip then reaches
  // memory: a double-bit flip as WUSER on beat 1, a single-bit flip corrected.
  task victim_flip_before(bit double_bit);
    int unsigned slice = double_bit ? 6 : 7;
    int unsigned first_set = double_bit ? 40 : 20;
    int unsigned ahead = 3;
    int unsigned set = first_set + ahead;
    int unsigned which = double_bit ? 2 : 1;
    lgn_err_code_e code = double_bit ? ERR_LBUF_UE : ERR_LBUF_CE;
    line_addr_t victim = env.line_in(slice, set, 0);
    int unsigned tracker;

    for (int unsigned index = 0; index <= ahead; index++)
      fill_set(0, slice, first_set + index, NUM_WAYS, 0, 1'b1);
    env.mem[slice].aw_ready_percent = 0;
    env.mem[slice].w_ready_percent = 0;
    for (int unsigned index = 0; index <= ahead; index++)
      evict_dirty(index % 4, slice, first_set + index, tracker);
    if (env.mem[slice].writes_of(victim) != 0) fail("victim line written back during the stall");

    // A read served from the victim line shows that the line has been captured
    read_victim(1, victim, 1'b0, "read of the victim line before the flip");
    settle();
    env.regs.check_record(which, slice, "record before the flip", -1, 0);

    flip_buffer(slice, tracker, 3, 2, 13);
    if (double_bit) begin
      flip_buffer(slice, tracker, 3, 2, 40);
      env.model.poison_buffer_word(victim, 1, 2);
    end
    env.wait_cycles(2);
    read_victim(2, victim, double_bit, "read of the victim line after the flip");
    settle();
    env.regs.check_record(which, slice, "record after a read of the victim line", int'(code), 1,
                          buffer_info(tracker, 1, 1, 2), 0);
    expect_error_irq(double_bit ? 32'h4 : 32'h2, "interrupt after the victim line read");

    env.mem[slice].aw_ready_percent = 100;
    env.mem[slice].w_ready_percent  = 100;
    wait_slice_idle(slice);
    settle();
    env.regs.check_record(which, slice, "record after the write-back", int'(code), 2,
                          buffer_info(tracker, 1, 1, 2), 1);
    env.regs.check_record(3 - which, slice, "other record of the slice", -1, 0);
    expect_writes(victim, 1, "victim line");
    memory_matches(victim, "written-back victim line");
  endtask

  // FLIP AFTER THE WRITE-BACK READ ITS VICTIM LINE
  // Both W beats have been taken and B is held, so the line stays under write-back and a
  // read is served from the victim line. Memory already holds the clean beat, and the flip
  // reaches the reader only: as poison, or corrected.
  task victim_flip_after(bit double_bit);
    int unsigned slice = double_bit ? 4 : 5;
    int unsigned set = double_bit ? 22 : 26;
    int unsigned which = double_bit ? 2 : 1;
    lgn_err_code_e code = double_bit ? ERR_LBUF_UE : ERR_LBUF_CE;
    line_addr_t victim = env.line_in(slice, set, 0);
    int unsigned tracker;
    bit taken;

    fill_set(0, slice, set, NUM_WAYS, 0, 1'b1);
    env.mem[slice].hold_write_responses = 1;
    evict_dirty(0, slice, set, tracker);
    for (int unsigned waited = 0; waited < 2000 && !taken; waited++) begin
      foreach (env.mem[slice].b_queue[index])
        if (env.mem[slice].b_queue[index].line == victim) taken = 1'b1;
      env.wait_cycles(1);
    end
    if (!taken) begin
      fail($sformatf("write-back of line %h did not finish its W beats", victim));
      env.mem[slice].hold_write_responses = 0;
      return;
    end
    memory_matches(victim, "victim line in memory before the flip");

    flip_buffer(slice, tracker, 3, 2, 13);
    if (double_bit) begin
      flip_buffer(slice, tracker, 3, 2, 40);
      env.model.poison_buffer_word(victim, 1, 2);
    end
    env.wait_cycles(2);
    read_victim(1, victim, double_bit, "read of the victim line after the flip");
    settle();
    env.regs.check_record(which, slice, "record after a read of the victim line", int'(code), 1,
                          buffer_info(tracker, 1, 1, 2), 0);
    expect_error_irq(double_bit ? 32'h4 : 32'h2, "interrupt after the victim line read");

    // The stored word is not rewritten, so a second read finds it again
    read_victim(2, victim, double_bit, "second read of the victim line");
    settle();
    env.regs.check_record(which, slice, "record after a second read", int'(code), 2,
                          buffer_info(tracker, 1, 1, 2), 1);

    // Memory took the beat before the flip
    if (double_bit) env.model.clear_word_poison(victim, 6);
    env.mem[slice].hold_write_responses = 0;
    wait_slice_idle(slice);
    settle();
    env.regs.check_record(which, slice, "record after the B", int'(code), 2,
                          buffer_info(tracker, 1, 1, 2), 1);
    env.regs.check_record(3 - which, slice, "other record of the slice", -1, 0);
    expect_writes(victim, 1, "victim line");
    memory_matches(victim, "written-back victim line");
  endtask

  // A partial write miss holds its write data in its request line while the fill is held.
  // Round 0 flips one bit in two words of beat 0 and in a check bit of beat 1, round 1 a
  // strobe bit of a byte outside the range, round 2 two bits of one written word, round 3
  // two bits of the strobe word of beat 0.
  task buffer_request();
    int unsigned slice = 5;
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned set = 23 + round;
      line_addr_t line = env.line_in(slice, set, 0);
      lgn_tb_request writer;
      lgn_tb_request request;
      int unsigned reads_before = env.mem[slice].reads;
      int unsigned tracker;
      int unsigned count;
      int unsigned which = (round >= 2) ? 2 : 1;
      int unsigned failed_word = (round == 3) ? 4 : 2;
      bit valid;
      lgn_err_code_e code;
      logic [51:0] info;

      env.regs.clear_all_records();
      env.mem[slice].hold_reads = 1;
      writer = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 47, 0);
      env.port[0].send(writer);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
      tracker = env.mem[slice].last_ar_id;
      env.wait_cycles(5);
      case (round)
        0: begin
          flip_buffer(slice, tracker, 0, 1, 7);
          flip_buffer(slice, tracker, 0, 3, 20);
          flip_buffer(slice, tracker, 1, 2, 70);
        end
        1: flip_buffer(slice, tracker, 0, 4, 5);
        3: begin
          flip_buffer(slice, tracker, 0, 4, 9);
          flip_buffer(slice, tracker, 0, 4, 30);
        end
        default: begin
          flip_buffer(slice, tracker, 0, 2, 3);
          flip_buffer(slice, tracker, 0, 2, 50);
        end
      endcase
      env.wait_cycles(2);
      env.mem[slice].hold_reads = 0;
      expect_response(writer, RSP_ACK, "partial write with a flipped request line");
      if (round == 2) env.model.poison_buffer_word(line, 0, 2);
      if (round == 3)
        for (int unsigned word = 0; word < 4; word++) env.model.poison_buffer_word(line, 0, word);
      wait_slice_idle(slice);
      settle();

      env.regs.read_record(which, slice, valid, code, count, info);
      case (round)
        0: begin
          if (!valid || code != ERR_LBUF_CE || count < 2 || (info != 52'(buffer_info(
                  tracker, 0, 0, 1
              )) && info != 52'(buffer_info(
                  tracker, 0, 1, 2
              ))))
            fail($sformatf(
                 "correctable record valid %0b code %0d count %0d info %h, expected ERR_LBUF_CE of beat 0 word 1 or beat 1 word 2, once per beat read",
                 valid,
                 code,
                 count,
                 info
                 ));
        end
        1: begin
          if (!valid || code != ERR_LBUF_CE || count < 1 || info != 52'(buffer_info(
                  tracker, 0, 0, 4
              )))
            fail($sformatf(
                 "correctable record valid %0b code %0d count %0d info %h, expected ERR_LBUF_CE of the strobe word",
                 valid,
                 code,
                 count,
                 info
                 ));
        end
        default: begin
          if (!valid || code != ERR_LBUF_UE || count < 1 || info != 52'(buffer_info(
                  tracker, 0, 0, failed_word
              )))
            fail($sformatf(
                 "uncorrectable record valid %0b code %0d count %0d info %h, expected ERR_LBUF_UE of beat 0 word %0d",
                 valid,
                 code,
                 count,
                 info,
                 failed_word
                 ));
        end
      endcase
      env.regs.check_record(3 - which, slice, $sformatf("round %0d other record", round), -1, 0);
      expect_error_irq((round >= 2) ? 32'h4 : 32'h2, $sformatf("round %0d interrupt", round));

      // The merged line is in the data array; a poisoned word there is never logged
      read_expect(1, line, 1'b1, "line merged from a flipped request line");
      if (round == 2) begin
        lgn_tb_request clean = lgn_tb_request::make_write(lgn_env::addr_of(line, 16), 7, 0);
        settle();
        env.regs.check_record(2, slice, "uncorrectable record after reading the poisoned word",
                              int'(ERR_LBUF_UE), int'(count));
        env.port[0].execute(clean);
        read(1, line, 0, request);
        if (request.rpoison[0]) fail("beat still poisoned after its poisoned word was written");
      end

      // A failed strobe word poisons the whole beat, so one clean word leaves it poisoned
      if (round == 3) begin
        lgn_tb_request clean = lgn_tb_request::make_write(lgn_env::addr_of(line, 16), 7, 0);
        env.port[0].execute(clean);
        read(1, line, 0, request);
        if (!request.rpoison[0]) fail("beat with a failed strobe word clean after one word");
        clean = lgn_tb_request::make_write(lgn_env::addr_of(line), 31, 0);
        env.port[0].execute(clean);
        read(1, line, 0, request);
        if (request.rpoison[0]) fail("beat still poisoned after all of it was written");
      end
    end
  endtask

  // DRAIN
  // A double-bit tag error on a valid way whose replacement entry fails parity leaves the
  // occupancy one above the lines held. A drain to quota 3 still reaches its quota. A drain
  // to quota 0 evicts every line, ends its pass one line over and logs the partition.
  task drain_over_quota();
    int unsigned slice = 3;
    int unsigned set = 40;
    int unsigned part = 5;
    data_t value;
    bit slverr;
    longint start;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;

    fill_set(0, slice, set, 4, part, 1'b0);
    fill_set(0, slice, set + 1, 2, part, 1'b1);
    expect_counter(slice, CNT_OCC, part, 6, "occupancy of six lines");

    flip_tag(slice, set, 1, 2);
    flip_tag(slice, set, 1, 5);
    flip_repl(slice, set, 1 * 10 + 2);
    env.wait_cycles(2);
    read_expect(1, env.line_in(slice, set, 0), 1'b1, "line of way 0", part);
    settle();
    env.regs.check_record(2, slice, "uncorrectable record", int'(ERR_TAG_UE), 1, way_info(set, 1),
                          0);
    env.regs.check_record(1, slice, "correctable record, one event per row", -1, 0);
    expect_counter(slice, CNT_OCC, part, 6,
                   "occupancy after losing a way whose replacement entry failed parity");
    expect_error_irq(32'h4, "interrupt after the tag error");
    env.regs.clear_record(2, slice);

    // Quota 3: the walk evicts ways 0, 2 and 3 of the first set and stops at the quota
    env.regs.set_quota(part, 3, slverr);
    if (slverr) fail("quota 3 refused");
    env.regs.end_interval();
    start = env.cycle;
    do begin
      read_counter(slice, CNT_OCC, part, value);
      if (env.cycle - start > env.regs.maint_limit()) begin
        fail($sformatf("drain to quota 3 left occupancy %0d", value));
        break;
      end
    end while (value > 3);
    env.wait_cycles(2000);
    expect_counter(slice, CNT_OCC, part, 3, "occupancy after the drain to quota 3");
    env.regs.check_record(2, slice, "record after a drain that reached its quota", -1, 0);
    for (int unsigned k = 0; k < 2; k++)
      read_expect(1, env.line_in(slice, set + 1, k), 1'b1, "line left by the drain", part);
    for (int unsigned k = 0; k < 4; k++)
      read_expect(1, env.line_in(slice, set, k), 1'b0, "line evicted by the drain", 0);

    // Quota 0: both real lines go and the occupancy stays at 1
    env.regs.set_quota(part, 0, slverr);
    if (slverr) fail("quota 0 refused");
    env.regs.end_interval();
    start = env.cycle;
    do begin
      env.regs.read_record(2, slice, valid, code, count, info);
      if (env.cycle - start > env.regs.maint_limit()) begin
        fail("drain to quota 0 logged nothing");
        break;
      end
    end while (!valid);
    settle();
    env.regs.check_record(2, slice, "record after a drain that ended over quota",
                          int'(ERR_DRAIN_OVER_QUOTA), 1, longint'(part), 0);
    env.regs.check_record(1, slice, "correctable record after the drains", -1, 0);
    expect_counter(slice, CNT_OCC, part, 1, "occupancy after the drain to quota 0");
    expect_error_irq(32'h4, "interrupt after the drain");
    wait_slice_idle(slice);
    for (int unsigned k = 0; k < 2; k++) begin
      expect_writes(env.line_in(slice, set + 1, k), 1, "dirty line drained");
      memory_matches(env.line_in(slice, set + 1, k), "dirty line drained");
      read_expect(1, env.line_in(slice, set + 1, k), 1'b0, "line evicted by the second drain", 0);
    end

    // A quota above the occupancy makes no drain
    env.regs.set_quota(part, 32'h7FFF_FFFF, slverr);
    env.regs.end_interval();
    env.wait_cycles(500);
    env.regs.check_record(2, slice, "record after the quota was raised", int'(ERR_DRAIN_OVER_QUOTA),
                          1);
  endtask

  // STASH FILL ERROR
  // 58 held reads take every tracker that the READ class may use (64 less the WRITE and
  // maintenance reserves), so a tracker that was never freed shows as a RETRY among them,
  // and the 59th read must be retried
  task expect_trackers_free(int unsigned slice, int unsigned first_set);
    lgn_tb_request held[$];
    lgn_tb_request extra;
    int unsigned retried_before[NUM_PORTS];
    int unsigned retried = 0;
    longint start = env.cycle;
    foreach (env.port[index]) retried_before[index] = env.port[index].retried;
    env.mem[slice].hold_reads = 1;
    for (int unsigned index = 0; index < 58; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(slice, first_set + index / 4, index % 4)), 63, 0
      );
      env.port[4+index%2].send(request);
      held.push_back(request);
    end
    foreach (held[index]) begin
      while (held[index].accept_cycle < 0 && env.cycle - start < 4000) env.wait_cycles(1);
    end
    env.wait_cycles(100);
    foreach (env.port[index]) retried += env.port[index].retried - retried_before[index];
    if (retried != 0) fail($sformatf("%0d of 58 reads into an idle slice retried", retried));

    extra =
        lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, first_set + 15, 0)), 63, 0);
    env.port[6].send(extra);
    while (env.port[6].retried == retried_before[6] && env.cycle - start < 8000) env.wait_cycles(1);
    if (env.port[6].retried == retried_before[6])
      fail("59th read admitted past the reserves, so the tracker check above proves nothing");
    env.mem[slice].hold_reads = 0;
    foreach (held[index]) expect_response(held[index], RSP_DATA, "read of the tracker check");
    expect_response(extra, RSP_DATA, "retried read of the tracker check");
    wait_slice_idle(slice);
  endtask

  // A partial STASH that allocates fails its fill while a read, a write and another STASH
  // wait on its line. Only the STASH gets ERROR, and the reader allocates the line afresh.
  task stash_rresp();
    int unsigned slice = 2;
    int unsigned set = 44;
    int unsigned part = 4;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request stash;
    lgn_tb_request waiting[3];
    lgn_tb_request other;
    int unsigned reads_before = env.mem[slice].reads;

    env.regs.set_stash_enable(part, 1'b1);
    env.regs.end_interval();
    env.mem[slice].hold_reads = 1;
    env.mem[slice].error_next_reads = 1;
    stash = lgn_tb_request::make_stash(lgn_env::addr_of(line, 4), 20, part);
    env.port[0].send(stash);
    while (env.mem[slice].reads == reads_before) env.wait_cycles(1);

    waiting[0] = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    waiting[1] = lgn_tb_request::make_write(lgn_env::addr_of(line, 40), 7, 0);
    waiting[2] = lgn_tb_request::make_stash(lgn_env::addr_of(line, 48), 15, part);
    foreach (waiting[index]) begin
      env.port[1+index].send(waiting[index]);
      env.wait_cycles(10);
    end
    other = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 1)), 63, 0);
    env.port[4].send(other);
    env.wait_cycles(60);
    env.mem[slice].hold_reads = 0;

    expect_response(stash, RSP_ERROR, "STASH whose fill failed");
    expect_response(waiting[0], RSP_DATA, "read waiting on the failed fill");
    expect_response(waiting[1], RSP_ACK, "write waiting on the failed fill");
    expect_response(waiting[2], RSP_ACK, "STASH waiting on the failed fill");
    expect_response(other, RSP_DATA, "read of another line of the set");
    wait_slice_idle(slice);
    settle();
    env.regs.check_record(2, slice, "record after the failed STASH fill", int'(ERR_AXI_RRESP), 1,
                          longint'(lgn_env::addr_of(line)), 0);
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    expect_error_irq(32'h4, "interrupt after the failed fill");
    expect_counter(slice, CNT_OCC, part, 0, "occupancy of the STASH partition");
    expect_counter(slice, CNT_OCC, 0, 2, "occupancy of the readers");
    read_expect(5, line, 1'b1, "line allocated by the waiting read");
    expect_trackers_free(slice, 300);
  endtask

  // TAG ENTRY OF A BUSY WAY
  // Hold the fills of a slice and start a partial write miss into an empty set, so way 0 is
  // busy when this returns
  task start_held_write(int unsigned slice, line_addr_t line, int unsigned port,
                        output lgn_tb_request writer);
    int unsigned reads_before = env.mem[slice].reads;
    env.mem[slice].hold_reads = 1;
    writer = lgn_tb_request::make_write(lgn_env::addr_of(line, 12), 9, 0);
    env.port[port].send(writer);
    while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    env.wait_cycles(5);
  endtask

  function void flip_tag_double(int unsigned slice, int unsigned set, int unsigned way);
    flip_tag(slice, set, way, 0);
    flip_tag(slice, set, way, 3);
  endfunction

  // A clean by address must write the line back, so an entry rebuilt from a dirty
  // allocation kept its dirty bit
  task expect_dirty(line_addr_t line, string what);
    int unsigned writes_before = env.mem[slice_of_line(line)].writes_of(line);
    bit slverr;
    env.regs.maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, lgn_env::addr_of(line),
                         env.regs.maint_limit(), slverr);
    if (slverr) fail("clean by address refused");
    expect_writes(line, writes_before + 1, what);
    memory_matches(line, what);
  endtask

  // The UE record after a busy entry failed with no lookup of its set before the fill
  // ended. Whether the bad row is read before the allocation rewrites it is not visible at
  // the ports, so it holds nothing or one ERR_TAG_UE, besides any RRESP event expected.
  task expect_alone_record(int unsigned slice, int unsigned set, int unsigned way,
                           int unsigned rresp, longint rresp_info);
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    env.regs.read_record(2, slice, valid, code, count, info);
    if (count < rresp || count > rresp + 1 || (count != 0 && !((code == ERR_TAG_UE && info == 52'(
            way_info(
            set, way
        ))) || (rresp != 0 && code == ERR_AXI_RRESP && info == 52'(rresp_info)))))
      fail($sformatf(
           "uncorrectable record holds code %0d count %0d info %h, expected %0d ERR_AXI_RRESP and at most one ERR_TAG_UE of way %0d",
           code,
           count,
           info,
           rresp,
           way
           ));
  endtask

  // The flip comes 1500 cycles into a held fill and the fill goes on for 3000 more, with
  // hits in the next set meanwhile. A second miss in the set reads the row after the flip,
  // or, when alone, is already in flight before it.
  task tag_busy_long(bit alone);
    int unsigned slice = 1;
    int unsigned set = 110;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request writer;
    lgn_tb_request other;
    int unsigned count;
    int unsigned reads_before;
    fill_set(0, slice, set + 1, 2, 0, 1'b0);
    start_held_write(slice, line, 0, writer);
    other = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 1)), 63, 0);
    reads_before = env.mem[slice].reads;
    if (alone) begin
      env.port[2].send(other);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    end
    env.wait_cycles(1500);
    flip_tag_double(slice, set, 0);
    env.wait_cycles(1500);
    for (int unsigned k = 0; k < 2; k++)
      read_expect(1, env.line_in(slice, set + 1, k), 1'b1, "hit beside the held fill");
    if (!alone) begin
      env.port[2].send(other);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    end
    env.wait_cycles(1500);
    settle();
    if (!alone)
      expect_record_at_least(2, slice, "uncorrectable record", ERR_TAG_UE, way_info(set, 0), 1,
                             count);
    env.mem[slice].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose busy tag entry failed");
    expect_response(other, RSP_DATA, "read beside it");
    wait_slice_idle(slice);
    settle();
    if (alone) expect_alone_record(slice, set, 0, 0, 0);
    read_expect(3, line, 1'b1, "line whose busy tag entry was rebuilt");
    read_expect(3, env.line_in(slice, set, 1), 1'b1, "line beside it");
    expect_counter(slice, CNT_OCC, 0, 4, "occupancy");
    expect_dirty(line, "line written into a way whose busy entry failed");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    if (!alone) expect_error_irq(32'h4, "interrupt");
  endtask

  // A write miss into a full set of dirty lines: the way is busy with a write-back and a
  // held fill when its tag entry fails. Unless alone, a hit in the set reads the row.
  task tag_busy_dirty(bit alone);
    int unsigned slice = 2;
    int unsigned set = 120;
    line_addr_t line = env.line_in(slice, set, NUM_WAYS);
    line_addr_t victim;
    int unsigned way = NUM_WAYS;
    int unsigned writes_before;
    lgn_tb_request writer;
    int unsigned count;
    fill_set(0, slice, set, NUM_WAYS, 0, 1'b1);
    writes_before = env.mem[slice].writes;
    start_held_write(slice, line, 0, writer);
    while (env.mem[slice].writes == writes_before) env.wait_cycles(1);
    victim = env.mem[slice].last_aw_line;
    for (int unsigned k = 0; k < NUM_WAYS; k++) if (env.line_in(slice, set, k) == victim) way = k;
    if (way == NUM_WAYS) begin
      fail($sformatf("write-back of line %h, which is not a line of the set", victim));
      return;
    end
    flip_tag_double(slice, set, way);
    env.wait_cycles(2);
    if (!alone)
      read_expect(1, env.line_in(slice, set, (way + 5) % NUM_WAYS), 1'b1, "hit in the set");
    env.wait_cycles(200);
    settle();
    if (!alone)
      expect_record_at_least(2, slice, "uncorrectable record", ERR_TAG_UE, way_info(set, way), 1,
                             count);
    expect_writes(victim, 1, "dirty victim");
    memory_matches(victim, "dirty victim written back");
    env.mem[slice].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose busy tag entry failed");
    wait_slice_idle(slice);
    settle();
    if (alone) expect_alone_record(slice, set, way, 0, 0);
    read_expect(2, line, 1'b1, "line whose busy tag entry was rebuilt");
    expect_counter(slice, CNT_OCC, 0, NUM_WAYS, "occupancy");
    expect_dirty(line, "line written into a way whose busy entry failed");
    read_expect(3, victim, 1'b0, "victim line");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    if (!alone) expect_error_irq(32'h4, "interrupt");
  endtask

  // Every way of a set busy, two set waiters, and a read and a write chained on the line of
  // way 3 when its tag entry fails
  task tag_busy_waiters();
    int unsigned slice = 3;
    int unsigned set = 130;
    lgn_tb_request fills[NUM_WAYS];
    lgn_tb_request waiters[2];
    lgn_tb_request chain[2];
    int unsigned reads_before = env.mem[slice].reads;
    int unsigned count;
    env.mem[slice].hold_reads = 1;
    foreach (fills[k]) begin
      fills[k] = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, k)), 63, 0);
      env.port[0].send(fills[k]);
      env.wait_cycles(4);
    end
    while (env.mem[slice].reads < reads_before + NUM_WAYS) env.wait_cycles(1);
    env.wait_cycles(5);
    flip_tag_double(slice, set, 3);
    env.wait_cycles(2);

    waiters[0] =
        lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, NUM_WAYS)), 63, 0);
    waiters[1] = lgn_tb_request::make_write(
        lgn_env::addr_of(env.line_in(slice, set, NUM_WAYS + 1), 20), 9, 0);
    chain[0] = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 3)), 63, 0);
    chain[1] = lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(slice, set, 3), 40), 7, 0);
    env.port[4].send(waiters[0]);
    env.port[5].send(waiters[1]);
    env.port[6].send(chain[0]);
    env.port[7].send(chain[1]);
    env.wait_cycles(200);
    settle();
    expect_record_at_least(2, slice, "uncorrectable record", ERR_TAG_UE, way_info(set, 3), 1,
                           count);
    env.mem[slice].hold_reads = 0;
    foreach (fills[k]) expect_response(fills[k], RSP_DATA, $sformatf("fill of way %0d", k));
    expect_response(waiters[0], RSP_DATA, "read waiting for the set");
    expect_response(waiters[1], RSP_ACK, "write waiting for the set");
    expect_response(chain[0], RSP_DATA, "read chained on way 3");
    expect_response(chain[1], RSP_ACK, "write chained on way 3");
    wait_slice_idle(slice);
    expect_counter(slice, CNT_OCC, 0, NUM_WAYS, "occupancy");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    expect_error_irq(32'h4, "interrupt");
  endtask

  // The fill of the busy way fails: ERROR, the way ends invalid and the write is lost.
  // A second miss in the set reads the row after the flip, or, when alone, before it.
  task tag_busy_failed_fill(bit alone);
    int unsigned slice = 5;
    int unsigned set = 140;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request writer;
    lgn_tb_request other;
    int unsigned reads_before;
    int unsigned count;
    env.mem[slice].error_next_reads = 1;
    start_held_write(slice, line, 0, writer);
    other = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 1)), 63, 0);
    reads_before = env.mem[slice].reads;
    if (alone) begin
      env.port[1].send(other);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
      env.wait_cycles(5);
    end
    flip_tag_double(slice, set, 0);
    env.wait_cycles(2);
    if (!alone) begin
      env.port[1].send(other);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
      settle();
      expect_record_at_least(2, slice, "uncorrectable record before the fill", ERR_TAG_UE, way_info(
                             set, 0), 1, count);
    end
    env.mem[slice].hold_reads = 0;
    expect_response(writer, RSP_ERROR, "write whose fill failed on a failed busy entry");
    expect_response(other, RSP_DATA, "read beside it");
    wait_slice_idle(slice);
    settle();
    if (alone) expect_alone_record(slice, set, 0, 1, longint'(lgn_env::addr_of(line)));
    else
      expect_record_at_least(2, slice, "uncorrectable record after the fill", ERR_TAG_UE, way_info(
                             set, 0), count + 1, count);
    expect_counter(slice, CNT_OCC, 0, 1, "occupancy after the failed fill");
    read_expect(2, line, 1'b0, "line whose fill failed");
    read_expect(2, env.line_in(slice, set, 1), 1'b1, "line beside it");
    expect_counter(slice, CNT_OCC, 0, 2, "occupancy after the refill");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    expect_error_irq(32'h4, "interrupt");
  endtask

  // A clean of every line starts while the way is busy with a failed entry; the walk passes
  // the set, returns to the way after the fill and writes the line back
  task tag_busy_walk();
    int unsigned slice = 6;
    int unsigned set = 3;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request writer;
    int unsigned count;
    bit slverr;
    bit done;
    start_held_write(slice, line, 0, writer);
    flip_tag_double(slice, set, 0);
    env.wait_cycles(2);
    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) fail("clean of every line refused");
    env.wait_cycles(1000);
    settle();
    expect_record_at_least(2, slice, "uncorrectable record", ERR_TAG_UE, way_info(set, 0), 1,
                           count);
    env.mem[slice].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose busy tag entry failed");
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    expect_writes(line, 1, "line cleaned after its fill");
    memory_matches(line, "line cleaned after its fill");
    read_expect(1, line, 1'b1, "line whose busy tag entry was rebuilt");
    expect_counter(slice, CNT_OCC, 0, 1, "occupancy");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    expect_error_irq(32'h4, "interrupt");
  endtask

  // The patrol scrub passes the set twice while the way is busy with a failed entry
  task tag_busy_scrub();
    int unsigned slice = 7;
    int unsigned set = 5;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request writer;
    int unsigned count;
    start_held_write(slice, line, 0, writer);
    flip_tag_double(slice, set, 0);
    env.wait_cycles(2);
    env.regs.set_scrub(4);
    env.wait_cycles(8 * env.sets + 500);
    env.regs.set_scrub(0);
    settle();
    expect_record_at_least(2, slice, "uncorrectable record", ERR_TAG_UE, way_info(set, 0), 1,
                           count);
    env.mem[slice].hold_reads = 0;
    expect_response(writer, RSP_ACK, "write whose busy tag entry failed");
    wait_slice_idle(slice);
    read_expect(1, line, 1'b1, "line whose busy tag entry was rebuilt");
    expect_counter(slice, CNT_OCC, 0, 1, "occupancy");
    expect_dirty(line, "line written into a way whose busy entry failed");
    env.regs.check_record(1, slice, "correctable record", -1, 0);
    expect_error_irq(32'h4, "interrupt");
  endtask
endclass
