// Requests to a line whose busy way lost its tag entry, around the end of the fill
class lgn_test_tag_rebuild extends lgn_test_ecc;
  localparam int FIRST_OFFSET = -4;
  localparam int LAST_OFFSET = 27;
  localparam longint ROUND_LIMIT = 6000;

  function new(string name);
    super.new(name, name);
  endfunction

  virtual task run();
    int unsigned rounds = LAST_OFFSET - FIRST_OFFSET + 1;
    set_budget(3 * rounds + 8, 0, rounds * 300 + 2000);
    env.wait_ready();
    // Fills of the slice come in issue order, so releasing one read lets the write's fill go
    env.mem[4].reorder = 1'b0;
    env.regs.clear_all_records();
    env.regs.irq_enable(32'h7);
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++)
      join_round(offset - FIRST_OFFSET, offset, name == "ecc_tag_busy_rebuilt_join");
    read_back_all();
  endtask

  task wait_or_fail(lgn_tb_request request, string what);
    longint start = env.cycle;
    while (!request.done) begin
      if (env.cycle - start > ROUND_LIMIT) begin
        lgn_report::fail_and_finish($sformatf(
                                    "%s: not answered within %0d cycles", what, ROUND_LIMIT));
        forever env.wait_cycles(1);
      end
      env.wait_cycles(1);
    end
  endtask

  // ROUND
  // A partial write misses into way 0 of an empty set and its fill is held. Way 0 loses its
  // tag entry, and with rebuild a miss to another line of the set then reads the row, which
  // rebuilds the entry from the allocation. The write's fill alone is let through, and a
  // read of the line is sent at OFFSET cycles from that release. A read that looks up the
  // line after the write's line entry has ended, while the way is still busy, must find the
  // rebuilt entry and wait for the install. A miss there would refill the line from memory,
  // without the written bytes.
  task join_round(int unsigned round, int offset, bit rebuild);
    int unsigned slice = 4;
    int unsigned set = 160 + round;
    line_addr_t line = env.line_in(slice, set, 0);
    lgn_tb_request head;
    lgn_tb_request other;
    lgn_tb_request joiner;
    int unsigned reads_before;
    bit waiting;
    string what = $sformatf("round %0d", round);

    wait_slice_idle(slice);
    start_held_write(slice, line, 0, head);
    flip_tag_double(slice, set, 0);
    env.wait_cycles(2);
    if (rebuild) begin
      reads_before = env.mem[slice].reads;
      other = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(slice, set, 1)), 63, 0);
      env.port[1].send(other);
      while (env.mem[slice].reads == reads_before) env.wait_cycles(1);
    end

    // Every held read past its latency, so the release lets the write's fill through at once
    env.wait_cycles(20);
    waiting = 1'b1;
    while (waiting) begin
      waiting = 1'b0;
      foreach (env.mem[slice].read_queue[index])
      if (env.mem[slice].read_queue[index].ready_cycle > env.cycle) waiting = 1'b1;
      env.wait_cycles(1);
    end

    joiner = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 1);
    if (offset < 0) begin
      env.port[7].send(joiner);
      env.wait_cycles(-offset);
      env.mem[slice].release_reads = 1;
    end else begin
      env.mem[slice].release_reads = 1;
      env.wait_cycles(offset);
      env.port[7].send(joiner);
    end
    wait_or_fail(head, {what, ", write"});
    wait_or_fail(joiner, {what, ", read of the written line"});
    env.mem[slice].hold_reads = 0;
    env.mem[slice].release_reads = 0;
    if (rebuild) wait_or_fail(other, {what, ", miss beside it"});

    expect_response(head, RSP_ACK, {what, ", write whose busy tag entry failed"});
    expect_response(joiner, RSP_DATA, {what, ", read of the written line"});
    if (rebuild) expect_response(other, RSP_DATA, {what, ", miss beside it"});
    lgn_report::info(
        $sformatf(
        "%s: read sent %0d cycles from the release, taken at %0d", what, offset, joiner.accept_cycle
        ));
  endtask
endclass
