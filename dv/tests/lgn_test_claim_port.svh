// Credited reads of one port and class with a grant pulse between their handshakes
class lgn_test_claim_port extends lgn_test;
  localparam int unsigned WRITE_FILLERS = 58;  // stashes without allocation, B held
  localparam int unsigned READ_FILLERS = 4;  // held fills in the READ reserve
  localparam int unsigned HELD_ERRORS = 24;
  // The owed port's output buffer and its refusal queue at the slice take the first ERRORs,
  // and the distributor queue must still take both credited reads behind them. Four are the
  // fewest that leave the port without refusal room and seven the most that still let the
  // first read in, so five are sent and the second read also gets its handshake in the hold.
  localparam int unsigned OWED_ERRORS = 5;
  localparam longint HOLD_CYCLES = 300;  // response ready held low after the first credited offer
  localparam longint CLAIM_LAST = RSV_TIMEOUT - 1;  // latest handshake after the pulse that claims
  localparam longint RETURN_AFTER = RSV_TIMEOUT + 1;  // an unclaimed reservation leaves the pool
  localparam longint NEVER = 64'h0000_0100_0000_0000;

  typedef struct {
    longint pulse;
    bit claimed;
    bit returned;
  } reservation_t;

  typedef struct {
    lgn_tb_request request;
    bit decided;
    bit admitted;
    longint handshake;
  } credited_t;

  string variant;
  int unsigned slice;
  int unsigned owed_port;
  int unsigned filler_port;
  int unsigned held_port;
  int unsigned next_set;
  lgn_tb_request owed_errors[$];
  longint ar_cycle[line_addr_t];

  // CLAIM MODEL
  // Reservations of the owed port, slice and READ class by pulse, and the credited
  // requests of that port in handshake order
  reservation_t reservations[$];
  credited_t credited[$];
  int unsigned pulses_seen;
  int unsigned returned;
  int unsigned refused;
  bit following;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  function line_addr_t fresh_line();
    return env.line_in(slice, next_set++, 0, 16384);
  endfunction

  virtual task run();
    int unsigned ports[$];
    env.cycle_limit = longint'(env.sets) + 20_000;
    slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    for (int unsigned port = 0; port < lgn_pkg::NUM_PORTS; port++) ports.push_back(port);
    for (int index = ports.size() - 1; index > 0; index--) begin
      int unsigned other = lgn_random::range(0, index);
      int unsigned value = ports[index];
      ports[index] = ports[other];
      ports[other] = value;
    end
    owed_port = ports[0];
    filler_port = ports[1];
    held_port = ports[2];
    next_set = 16;
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    fork
      watch_reads();
    join_none
    env.wait_ready();
    lgn_report::info($sformatf("slice %0d, owed port %0d, filler port %0d, held port %0d", slice,
                               owed_port, filler_port, held_port));
    case (variant)
      "wait", "edge", "returned": round(variant);
      default: fail($sformatf("unknown claim variant %s", variant));
    endcase
  endtask

  // First AR handshake of every line of the slice
  task watch_reads();
    forever begin
      env.wait_cycles(1);
      if (env.mem[slice].last_ar_cycle == env.cycle && !ar_cycle.exists(env.mem[slice].last_ar_line))
        ar_cycle[env.mem[slice].last_ar_line] = env.cycle;
    end
  endtask

  task wait_until(longint cycle);
    while (env.cycle < cycle) env.wait_cycles(1);
  endtask

  // CLAIM MODEL STEP
  // Runs once a cycle after the ports have sampled it: new pulses first, then the
  // credited handshakes of the cycle, then the returns of unclaimed reservations
  function void step_claims();
    while (pulses_seen < env.port[owed_port].grant_cycles[slice][0].size()) begin
      reservation_t entry;
      entry.pulse = env.port[owed_port].grant_cycles[slice][0][pulses_seen];
      entry.claimed = 0;
      entry.returned = 0;
      reservations.push_back(entry);
      pulses_seen++;
    end
    foreach (credited[index]) begin
      lgn_tb_request request = credited[index].request;
      if (credited[index].decided) continue;
      if (request.accept_cycle < 0 || !request.credited) break;
      claim(index, request.accept_cycle);
    end
    foreach (reservations[index]) begin
      if (reservations[index].claimed || reservations[index].returned) continue;
      if (env.cycle >= reservations[index].pulse + RETURN_AFTER) begin
        reservations[index].returned = 1'b1;
        returned++;
      end
    end
  endfunction

  // The oldest reservation whose pulse is 0 to 4095 cycles before the handshake
  function void claim(int unsigned index, longint handshake);
    credited[index].decided = 1'b1;
    credited[index].handshake = handshake;
    credited[index].admitted = 0;
    foreach (reservations[position]) begin
      longint age = handshake - reservations[position].pulse;
      if (reservations[position].claimed || age < 0 || age > CLAIM_LAST) continue;
      reservations[position].claimed = 1'b1;
      credited[index].admitted = 1'b1;
      break;
    end
    if (!credited[index].admitted) begin
      refused++;
      credited[index].request.expect_error = 1'b1;
    end
  endfunction

  task follow_claims();
    while (following) begin
      env.wait_cycles(1);
      step_claims();
    end
  endtask

  function void add_credited(lgn_tb_request request);
    credited_t entry;
    entry.request = request;
    entry.decided = 0;
    entry.admitted = 0;
    entry.handshake = -1;
    credited.push_back(entry);
  endfunction

  // SETUP
  // An unloaded read miss from the owed port, for its handshake-to-AR time
  task baseline(output longint latency);
    lgn_tb_request request;
    line_addr_t line = fresh_line();
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    env.port[owed_port].execute(request);
    latency = ar_cycle.exists(line) ? ar_cycle[line] - request.accept_cycle : -1;
    if (latency < 0) fail($sformatf("%s: no AR seen for the baseline miss", request.describe()));
  endtask

  // Every tracker a READ may take is held: the WRITE class's share by stashes without
  // allocation that wait for their B, and the READ reserve by held fills. The fills are
  // few, so that the credited reads' own ARs are not held back by the read limit.
  task fill();
    lgn_tb_request fillers[$];
    longint start = env.cycle;
    env.mem[slice].hold_write_responses = 1;
    env.mem[slice].hold_reads = 1;
    env.mem[slice].interleave = 0;  // a released fill completes before the next one starts
    env.port[filler_port].max_outstanding = 64;
    for (int unsigned index = 0; index < WRITE_FILLERS + READ_FILLERS; index++) begin
      lgn_tb_request request;
      if (index == WRITE_FILLERS) begin
        foreach (fillers[position])
          while (fillers[position].accept_cycle < 0 && env.cycle - start < 2000)
            env.wait_cycles(1);
        env.wait_cycles(100);
      end
      if (index < WRITE_FILLERS)
        request = lgn_tb_request::make_stash(lgn_env::addr_of(fresh_line()), 63, 0);
      else request = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
      env.port[filler_port].send(request);
      fillers.push_back(request);
    end
    foreach (fillers[position])
      while (fillers[position].accept_cycle < 0 && env.cycle - start < 3000) env.wait_cycles(1);
    env.wait_cycles(100);
    foreach (fillers[position]) begin
      if (fillers[position].accept_cycle < 0)
        lgn_report::fail_and_finish($sformatf("%s: filler not accepted",
                                              fillers[position].describe()));
      else if (fillers[position].retries != 0)
        fail($sformatf("%s: filler retried", fillers[position].describe()));
    end
  endtask

  // Two uncredited reads of the owed port, both retried, so two credits are owed
  task retry_two(output lgn_tb_request first, output lgn_tb_request second);
    longint start = env.cycle;
    env.port[owed_port].hold_while_owed = 0;
    first = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
    second = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
    first.resend_offset = NEVER;
    second.resend_offset = NEVER;
    env.port[owed_port].send(first);
    env.port[owed_port].send(second);
    while ((first.retries == 0 || second.retries == 0) && env.cycle - start < 500)
      env.wait_cycles(1);
    env.port[owed_port].hold_while_owed = 1;
    if (first.retries == 0 || second.retries == 0)
      lgn_report::fail_and_finish("reads not retried with every tracker a READ may take held");
  endtask

  // One held fill is let through, and its freed tracker must be granted to the owed port
  task release_one(output longint pulse);
    int unsigned granted = env.port[owed_port].grant_cycles[slice][0].size();
    longint start = env.cycle;
    pulse = -1;
    env.mem[slice].release_reads = 1;
    while (env.port[owed_port].grant_cycles[slice][0].size() == granted && env.cycle - start < 1000)
      env.wait_cycles(1);
    if (env.port[owed_port].grant_cycles[slice][0].size() == granted) begin
      lgn_report::fail_and_finish($sformatf(
                                  "no READ grant of slice %0d to port %0d after a released fill",
                                  slice, owed_port));
      return;
    end
    pulse = env.port[owed_port].grant_cycles[slice][0][$];
  endtask

  // The owed port sends the slice illegal requests just before its first credited read
  // and keeps its response ready low, so their ERRORs stay in its refusal queue at the
  // slice. The queue then has no room, the slice passes over the port's next header and
  // the credited read waits in the distributor after its handshake until the hold ends.
  // Another port's refusals hold back only that port, so the held port's ERRORs are
  // there only as load beside it.
  task stall(longint offer);
    env.port[owed_port].response_ready_percent = 0;
    env.port[held_port].response_ready_percent = 0;
    for (int unsigned index = 0; index < OWED_ERRORS; index++) begin
      lgn_tb_request request = lgn_tb_request::make(4'(lgn_random::range(3, 15)),
                                                    lgn_env::addr_of(fresh_line()), 0, 0);
      request.not_before = offer - 30;
      env.port[owed_port].send(request);
      owed_errors.push_back(request);
    end
    for (int unsigned index = 0; index < HELD_ERRORS; index++) begin
      lgn_tb_request request = lgn_tb_request::make(4'(lgn_random::range(3, 15)),
                                                    lgn_env::addr_of(fresh_line()), 0, 0);
      request.not_before = offer - 30;
      env.port[held_port].send(request);
    end
    wait_until(offer + HOLD_CYCLES);
    env.port[owed_port].response_ready_percent = 100;
    env.port[held_port].response_ready_percent = 100;
    env.port[held_port].wait_idle();
    foreach (owed_errors[index]) while (!owed_errors[index].done) env.wait_cycles(1);
  endtask

  task wait_handshake(lgn_tb_request request, longint limit, string what);
    longint start = env.cycle;
    while ((request.accept_cycle < 0 || !request.credited) && !request.done &&
           env.cycle - start < limit)
      env.wait_cycles(1);
    if (request.accept_cycle < 0 || !request.credited)
      lgn_report::fail_and_finish($sformatf("%s: %s not offered with credited set", request.describe(),
                                            what));
  endtask

  // Request record against the claim model's events since the last clear, plus others
  task check_events(int unsigned others, int unsigned events_before, string when);
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    int unsigned wanted = others + returned + refused - events_before;
    env.regs.read_record(0, 0, valid, code, count, info);
    if (count != wanted)
      fail($sformatf("%s: %0d request errors logged (first %s), expected %0d: %0d returned, %0d refused, %0d others",
                     when, count, code.name(), wanted, returned, refused, others));
    else
      lgn_report::info($sformatf("%s: %0d request errors logged, first %s", when, count,
                                 code.name()));
    if (others == 0 && wanted != 0 && count != 0 && code != ERR_REQ_RSV_TIMEOUT &&
        code != ERR_REQ_CREDIT)
      fail($sformatf("%s: first request error %s, expected a time-out or ERR_REQ_CREDIT", when,
                     code.name()));
    if (others != 0 && count != 0 && events_before == returned + refused &&
        code != ERR_REQ_OPCODE)
      fail($sformatf("%s: first request error %s, expected the held port's ERR_REQ_OPCODE",
                     when, code.name()));
  endtask

  // ROUND
  task round(string kind);
    lgn_tb_request first;
    lgn_tb_request second;
    lgn_tb_request extra;
    longint latency;
    longint first_pulse;
    longint second_pulse;
    longint offset;
    longint first_read;
    int unsigned grants_before[lgn_pkg::NUM_PORTS][2];
    int unsigned events_before;

    baseline(latency);
    fill();
    if (lgn_report::finish_requested) return;
    foreach (grants_before[port, cls])
      grants_before[port][cls] = env.port[port].grant_cycles[slice][cls].size();
    pulses_seen = env.port[owed_port].grant_cycles[slice][0].size();
    retry_two(first, second);
    if (lgn_report::finish_requested) return;
    add_credited(first);
    add_credited(second);
    env.regs.clear_record(0, 0);
    events_before = 0;
    following = 1'b1;
    fork
      follow_claims();
    join_none

    case (kind)
      "wait": offset = lgn_random::range(60, 120);
      "edge": offset = lgn_random::range(4088, 4095);
      default: offset = lgn_random::range(4098, 4110);
    endcase
    first.resend_offset = offset;
    release_one(first_pulse);
    if (lgn_report::finish_requested) return;

    if (kind == "returned") begin
      // The second reservation is granted long before the first read is sent, which is
      // after the first reservation has left the pool
      env.wait_cycles(lgn_random::range(200, 400));
      release_one(second_pulse);
      if (lgn_report::finish_requested) return;
      second.resend_offset = first_pulse + offset + lgn_random::range(2, 20) - second_pulse;
      wait_handshake(first, offset + 200, "first credited read");
      wait_handshake(second, 200, "second credited read");
    end else begin
      longint release_at;
      wait_until(first_pulse + offset - 40);
      fork
        stall(first_pulse + offset);
      join_none
      wait_handshake(first, 200, "first credited read");
      if (lgn_report::finish_requested) return;
      if (kind == "wait") release_at = first.accept_cycle + lgn_random::range(20, 80);
      else release_at = first_pulse + RETURN_AFTER + lgn_random::range(1, 20);
      if (release_at < first.accept_cycle + 10) release_at = first.accept_cycle + 10;
      wait_until(release_at);
      release_one(second_pulse);
      if (lgn_report::finish_requested) return;
      second.resend_offset = lgn_random::range(0, 40);
      wait_handshake(second, HOLD_CYCLES + 200, "second credited read");
      if (lgn_report::finish_requested) return;

      // ERRORs of the stall, then a credited read that must find no reservation left
      wait_until(first_pulse + offset + HOLD_CYCLES);
      env.port[held_port].wait_idle();
      foreach (owed_errors[index]) while (!owed_errors[index].done) env.wait_cycles(1);
      env.wait_cycles(20);
      check_events(HELD_ERRORS + OWED_ERRORS, 0, "after the stall's ERRORs");
      env.regs.clear_record(0, 0);
      events_before = returned + refused;
      extra = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
      extra.force_credited = 1'b1;
      add_credited(extra);
      env.port[owed_port].send(extra);
      wait_handshake(extra, 500, "extra credited read");
    end

    // Fills and B let through, then every request completes
    env.wait_cycles(20);
    env.mem[slice].hold_reads = 0;
    env.mem[slice].hold_write_responses = 0;
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
    if (kind == "wait") wait_until(second_pulse + RETURN_AFTER + 20);
    env.wait_cycles(20);
    following = 1'b0;
    env.wait_cycles(2);
    check_events(0, events_before, "at the end of the round");

    // Case reached
    first_read = ar_cycle.exists(first.line()) ? ar_cycle[first.line()] : -1;
    lgn_report::info($sformatf(
                     "pulses %0d and %0d, credited handshakes %0d and %0d (%0d and %0d after the first pulse), first read's AR %0d, unloaded handshake to AR %0d",
                     first_pulse, second_pulse, credited[0].handshake, credited[1].handshake,
                     credited[0].handshake - first_pulse, credited[1].handshake - first_pulse,
                     first_read, latency));
    if (kind != "returned")
      lgn_report::info($sformatf(
                       "first read's AR %0d cycles after the second pulse, %0d after its handshake",
                       first_read - second_pulse, first_read - credited[0].handshake));
    if (kind == "returned") begin
      if (credited[0].handshake - first_pulse < RETURN_AFTER || second_pulse > credited[0].handshake)
        fail("case not reached: the first read's handshake is not after the return of the first reservation with the second one granted");
    end else begin
      if (credited[0].handshake - first_pulse > CLAIM_LAST || second_pulse <= credited[0].handshake)
        fail("case not reached: the second grant does not come after a claiming handshake");
      if (first_read < 0 || first_read - latency <= second_pulse)
        fail($sformatf(
             "case not reached: the first credited read's AR came %0d cycles after the second pulse, within the unloaded %0d",
             first_read - second_pulse, latency));
      if (kind == "edge" && first_read - latency <= first_pulse + RETURN_AFTER)
        fail("case not reached: the first credited read was not held past the first reservation's return");
    end

    // Verdict by the claim model
    foreach (credited[index]) begin
      lgn_tb_request request = credited[index].request;
      lgn_rsp_type_e wanted = credited[index].admitted ? RSP_DATA : RSP_ERROR;
      if (!credited[index].decided) begin
        fail($sformatf("%s: no credited handshake", request.describe()));
        continue;
      end
      lgn_report::info($sformatf("%s: handshake %0d, %s, expected %s", request.describe(),
                                 credited[index].handshake, request.rtype.name(), wanted.name()));
      if (!request.done || request.rtype != wanted)
        fail($sformatf("%s: credited handshake %0d, answered %s, expected %s", request.describe(),
                       credited[index].handshake, request.done ? request.rtype.name() : "nothing",
                       wanted.name()));
    end
    foreach (grants_before[port, cls]) begin
      int unsigned wanted = (port == owed_port && cls == 0) ? 2 : 0;
      int unsigned seen = env.port[port].grant_cycles[slice][cls].size() - grants_before[port][cls];
      if (seen != wanted)
        fail($sformatf("port %0d: %0d grants of slice %0d class %0d in the round, expected %0d",
                       port, seen, slice, cls, wanted));
    end
  endtask
endclass
