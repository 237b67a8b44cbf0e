// Lookups of a line around the install that rewrites its busy way's failed tag entry
class lgn_test_tag_install_lookup extends lgn_test_checked;
  localparam int unsigned ROUNDS = 32;  // one offset each
  localparam int FIRST_OFFSET = -4;
  localparam int unsigned FULL_SETS = 4;  // prefilled sets per slice
  localparam int unsigned FIRST_SET = 40;
  localparam int unsigned HOLDER_SET = 300;
  localparam longint ROUND_LIMIT = 6000;

  typedef struct {
    int unsigned slice;
    int unsigned set;
    int unsigned hits;  // ways hit after the prefill, which moves the victim off way 0
    int offset;
  } round_t;

  round_t rounds[ROUNDS];
  int unsigned victims[ROUNDS];

  function new(string name);
    super.new(name, name);
  endfunction

  virtual task run();
    set_budget(FULL_SETS * (NUM_WAYS + NUM_WAYS) + 4 * ROUNDS, 0, ROUNDS * 600);
    env.wait_ready();
    env.regs.clear_all_records();
    foreach (rounds[index]) begin
      rounds[index].slice = index % NUM_SLICES;
      rounds[index].set = FIRST_SET + 3 * (index / NUM_SLICES);
      rounds[index].hits = (5 * index + 3) % NUM_WAYS;
      rounds[index].offset = FIRST_OFFSET + int'(index);
      env.mem[rounds[index].slice].reorder = 1'b0;
    end
    prefill();
    foreach (rounds[index]) begin
      if (lgn_report::finish_requested) break;
      install_round(index);
    end
    check_after();
    read_back_all();
  endtask

  // PREFILL
  // Each round's set gets sixteen clean lines of partition 0 and then hits on its first
  // ways, with the replacement model predicting every hit and miss. Sets of different
  // rounds proceed side by side, one request per set in flight.
  task prefill();
    env.model.exact = 1'b1;
    foreach (rounds[index]) begin
      automatic int unsigned round = index;
      fork
        begin
          lgn_tb_request request;
          for (int unsigned k = 0; k < NUM_WAYS; k++)
            read(round % NUM_PORTS, env.line_in(rounds[round].slice, rounds[round].set, k), 0,
                 request);
          for (int unsigned k = 0; k < rounds[round].hits; k++)
            read(round % NUM_PORTS, env.line_in(rounds[round].slice, rounds[round].set, k), 0,
                 request);
        end
      join_none
    end
    wait fork;
    env.drain();
    void'(env.model.exact_step_clean("prefill"));
    env.model.exact = 1'b0;
  endtask

  function int unsigned predicted_victim(int unsigned round, line_addr_t line);
`ifdef LGN_REPL_MODEL
    lgn_repl_model_pkg::repl_request_t answer;
    answer = env.model.repl[rounds[round].slice].request(line, 0, KIND_READ);
    if (answer.result.outcome != lgn_repl_model_pkg::REPL_MISS) begin
      fail($sformatf("round %0d: model outcome %s for a new line in a full set", round,
                     answer.result.outcome.name()));
      return 0;
    end
    if (answer.victim_dirty) fail($sformatf("round %0d: model predicts a dirty victim", round));
    return int'(answer.result.way);
`else
    fail("the victim prediction needs the replacement model, which is not compiled in");
    return 0;
`endif
  endfunction

  task wait_or_fail(lgn_tb_request request, string what);
    longint start = env.cycle;
    while (!request.done) begin
      if (env.cycle - start > ROUND_LIMIT) begin
        lgn_report::fail_and_finish($sformatf("%s: not answered within %0d cycles", what,
                                              ROUND_LIMIT));
        forever env.wait_cycles(1);
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_read_issued(int unsigned slice, int unsigned reads_before, string what,
                        output int unsigned id);
    longint start = env.cycle;
    while (env.mem[slice].reads == reads_before) begin
      if (env.cycle - start > ROUND_LIMIT) begin
        lgn_report::fail_and_finish($sformatf("%s: no AR within %0d cycles", what, ROUND_LIMIT));
        forever env.wait_cycles(1);
      end
      env.wait_cycles(1);
    end
    id = env.mem[slice].last_ar_id;
  endtask

  // ROUND
  // A holder miss in another set takes the slice's first tracker, and a read miss of X
  // allocates the predicted way with its fill held. The holder's fill then lets its tracker
  // go, and a second read of X takes that tracker and waits behind the miss. A double-bit
  // flip, one tag bit and one check bit, hits the busy way's entry, and no lookup of the set
  // follows, so the install rewrites the unreadable entry. A read of X from a third port is
  // sent OFFSET cycles from the release of the fill, which moves the lookups around the
  // install by a different distance in every round.
  task install_round(int unsigned round);
    int unsigned slice = rounds[round].slice;
    int unsigned set = rounds[round].set;
    line_addr_t line = env.line_in(slice, set, NUM_WAYS + 1);
    line_addr_t holder_line = env.line_in(slice, HOLDER_SET + round, 0);
    int unsigned victim;
    int unsigned holder_id;
    int unsigned miss_id;
    int unsigned reads_before;
    int offset = rounds[round].offset;
    longint release_cycle;
    lgn_tb_request holder;
    lgn_tb_request miss;
    lgn_tb_request waiter;
    lgn_tb_request probe;
    bit waiting;
    string what = $sformatf("round %0d, slice %0d set %0d", round, slice, set);

    wait_slice_idle(slice);
    env.wait_cycles(8);

    reads_before = env.mem[slice].reads;
    env.mem[slice].held_fills[holder_line] = 1'b1;
    holder = lgn_tb_request::make_read(lgn_env::addr_of(holder_line), 63, 0);
    env.port[(round + 1) % NUM_PORTS].send(holder);
    wait_read_issued(slice, reads_before, {what, ", holder"}, holder_id);

    victim = predicted_victim(round, line);
    victims[round] = victim;
    reads_before = env.mem[slice].reads;
    env.mem[slice].held_fills[line] = 1'b1;
    miss = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[(round + 2) % NUM_PORTS].send(miss);
    wait_read_issued(slice, reads_before, {what, ", miss"}, miss_id);

    env.mem[slice].held_fills.delete(holder_line);
    wait_or_fail(holder, {what, ", holder"});
    env.wait_cycles(12);
    waiter = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[(round + 3) % NUM_PORTS].send(waiter);
    env.wait_cycles(40);

    flip_tag(slice, set, victim, (7 * round) % (tag_entry_width() - 13));
    flip_tag(slice, set, victim, tag_entry_width() - 7 + round % 7);
    env.wait_cycles(4);

    // The held fill is past its latency, so the release sends its first beat at once
    waiting = 1'b1;
    while (waiting) begin
      waiting = 1'b0;
      foreach (env.mem[slice].read_queue[index])
      if (env.mem[slice].read_queue[index].ready_cycle > env.cycle) waiting = 1'b1;
      env.wait_cycles(1);
    end

    probe = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    if (offset < 0) begin
      env.port[(round + 4) % NUM_PORTS].send(probe);
      env.wait_cycles(-offset);
      release_cycle = env.cycle;
      env.mem[slice].held_fills.delete(line);
    end else begin
      release_cycle = env.cycle;
      env.mem[slice].held_fills.delete(line);
      env.wait_cycles(offset);
      env.port[(round + 4) % NUM_PORTS].send(probe);
    end
    wait_or_fail(miss, {what, ", miss"});
    wait_or_fail(waiter, {what, ", read waiting behind the miss"});
    wait_or_fail(probe, {what, ", read near the install"});
    expect_response(holder, RSP_DATA, {what, ", holder"});
    expect_response(miss, RSP_DATA, {what, ", miss into the way whose entry failed"});
    expect_response(waiter, RSP_DATA, {what, ", read waiting behind the miss"});
    expect_response(probe, RSP_DATA, {what, ", read near the install"});
    lgn_report::info($sformatf(
                     "%s: victim way %0d, holder id %0d, miss id %0d, read sent %0d cycles from the release, taken %0d cycles after it",
                     what, victim, holder_id, miss_id, offset, probe.accept_cycle - release_cycle));
  endtask

  // AFTER THE ROUNDS
  // Every rebuilt line must hit, and every set still holds sixteen lines of partition 0
  // besides the holder's line. The uncorrectable record may hold one ERR_TAG_UE for each
  // round whose bad row a lookup read before the install rewrote it, and nothing else.
  task check_after();
    int unsigned per_slice[NUM_SLICES] = '{default: 0};
    foreach (rounds[index]) begin
      read_expect(index % NUM_PORTS,
                  env.line_in(rounds[index].slice, rounds[index].set, NUM_WAYS + 1), 1'b1,
                  $sformatf("round %0d, line installed over a failed entry", index));
      per_slice[rounds[index].slice]++;
    end
    settle();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      bit valid;
      lgn_err_code_e code;
      int unsigned count;
      logic [51:0] info;
      expect_counter(slice, CNT_OCC, 0, per_slice[slice] * (NUM_WAYS + 1), "occupancy");
      env.regs.read_record(2, slice, valid, code, count, info);
      if (valid && (code != ERR_TAG_UE || count > per_slice[slice]))
        fail($sformatf(
             "slice %0d uncorrectable record holds code %0d count %0d, expected at most %0d ERR_TAG_UE",
             slice, code, count, per_slice[slice]));
      env.regs.check_record(1, slice, $sformatf("slice %0d correctable record", slice), -1, 0);
    end
  endtask
endclass
