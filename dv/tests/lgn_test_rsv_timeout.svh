// Reservation time-out counted at the port, from each grant pulse to the credited handshake
class lgn_test_rsv_timeout extends lgn_test;
  localparam int unsigned FILLERS = 58;  // READ trackers held behind fills, so reads are retried
  localparam int unsigned FILLER_PORT = 7;
  localparam int unsigned CONTENDED_PORT = 7;
  localparam int unsigned GRANT_SPACING = 300;  // cycles between grants, so records stay apart
  localparam int unsigned COMPETITORS = 4;  // full-line writes per other port beside the contended read
  localparam int unsigned PRIME_LEAD = 20;  // cycles before the contended offer of its own port's write
  localparam int unsigned WRITE_LEAD = 2;  // cycles before the contended offer of the other writes
  localparam int unsigned HELD_PORT = 6;  // holds its response ready low while its ERRORs queue
  localparam int unsigned HELD_ERRORS = 24;
  // The contended port's output buffer and its refusal queue at the slice take four of its
  // ERRORs, and its distributor queue takes the fifth and the credited read behind it
  localparam int unsigned OWN_ERRORS = 5;
  localparam int unsigned HELD_AFTER = 60;  // cycles after the contended offer that ready stays low
  localparam longint KEEP_LIMIT = RSV_TIMEOUT - 1;  // latest handshake after the pulse that keeps it
  localparam longint LOSE_FROM = RSV_TIMEOUT;  // earliest handshake after the pulse that loses it

  typedef struct {
    lgn_tb_request request;
    int unsigned port;
    longint offset;
    int unsigned contention;  // 0 none, 1 writes of the other ports, 2 its own held ERRORs
    longint seen;  // handshake cycle minus grant pulse cycle
    bit keep;
    bit lose;
  } attempt_t;

  attempt_t attempts[$];
  int unsigned slice;
  int unsigned next_set;
  int unsigned kept;
  int unsigned lost;
  longint ar_cycle[line_addr_t];
  lgn_tb_request prime;  // own port's write in front of the contended read
  lgn_tb_request competitors[$];

  function new(string name);
    super.new(name);
  endfunction

  function line_addr_t fresh_line();
    return env.line_in(slice, next_set++, 0, 16384);
  endfunction

  virtual task run();
    longint offsets[2][lgn_pkg::NUM_PORTS] = '{
        '{4088, 4090, 4092, 4094, 4096, 4098, 4100, 4086},
        '{4089, 4091, 4093, 4095, 4097, 4099, 4087, 4080}
    };
    env.cycle_limit = longint'(env.sets) + 2 * (3000 + 8 * GRANT_SPACING + RSV_TIMEOUT + 1000);
    slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    next_set = 16;
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    fork
      watch_reads();
    join_none
    env.wait_ready();
    for (int unsigned round_index = 0; round_index < 2; round_index++) begin
      longint round_offsets[lgn_pkg::NUM_PORTS];
      longint shuffled[$];
      for (int unsigned port = 0; port < CONTENDED_PORT; port++)
        shuffled.push_back(offsets[round_index][port]);
      for (int index = shuffled.size() - 1; index > 0; index--) begin
        int unsigned other = lgn_random::range(0, index);
        longint value = shuffled[index];
        shuffled[index] = shuffled[other];
        shuffled[other] = value;
      end
      foreach (shuffled[port]) round_offsets[port] = shuffled[port];
      round_offsets[CONTENDED_PORT] = offsets[round_index][CONTENDED_PORT];
      round(round_index, round_offsets, round_index + 1);
    end
    lgn_report::info($sformatf("slice %0d: %0d credited reads kept their reservation, %0d lost it",
                               slice, kept, lost));
  endtask

  // First AR handshake of every line of the slice
  task watch_reads();
    forever begin
      env.wait_cycles(1);
      if (env.mem[slice].last_ar_cycle == env.cycle && !ar_cycle.exists(env.mem[slice].last_ar_line))
        ar_cycle[env.mem[slice].last_ar_line] = env.cycle;
    end
  endtask

  // FILL
  // The slice's READ trackers wait on held fills, so one read from every port is retried
  task fill_and_retry(longint offsets[lgn_pkg::NUM_PORTS], int unsigned contention);
    lgn_tb_request fillers[$];
    env.mem[slice].hold_reads = 1;
    env.mem[slice].interleave = 0;
    env.port[FILLER_PORT].max_outstanding = 64;
    for (int unsigned index = 0; index < FILLERS; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
      env.port[FILLER_PORT].send(request);
      fillers.push_back(request);
    end
    foreach (fillers[index]) while (fillers[index].accept_cycle < 0) env.wait_cycles(1);
    env.wait_cycles(100);
    foreach (fillers[index])
      if (fillers[index].retries != 0) fail($sformatf("%s: filler retried", fillers[index].describe()));

    for (int unsigned port = 0; port < lgn_pkg::NUM_PORTS; port++) begin
      attempt_t attempt;
      attempt.request = lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0);
      attempt.request.resend_offset = offsets[port];
      attempt.port = port;
      attempt.offset = offsets[port];
      attempt.contention = (port == CONTENDED_PORT) ? contention : 0;
      attempt.seen = -1;
      env.port[port].send(attempt.request);
      attempts.push_back(attempt);
    end
    foreach (attempts[index]) begin
      longint start = env.cycle;
      while (attempts[index].request.retries == 0 && env.cycle - start < 500) env.wait_cycles(1);
      if (attempts[index].request.retries == 0)
        fail_and_finish($sformatf("%s: not retried with every READ tracker held",
                                  attempts[index].request.describe()));
    end
  endtask

  function void fail_and_finish(string reason);
    lgn_report::fail_and_finish(reason);
  endfunction

  // GRANTS
  // One held fill at a time is let through, so each owed port is granted on its own
  task grant_one_by_one(output longint last_grant);
    int unsigned granted[lgn_pkg::NUM_PORTS];
    foreach (granted[port]) granted[port] = env.port[port].grant_cycles[slice][0].size();
    last_grant = -1;
    for (int unsigned round_grant = 0; round_grant < lgn_pkg::NUM_PORTS; round_grant++) begin
      longint start = env.cycle;
      int unsigned total;
      env.mem[slice].release_reads = 1;
      do begin
        env.wait_cycles(1);
        total = 0;
        foreach (granted[port])
        total += env.port[port].grant_cycles[slice][0].size() - granted[port];
      end while (total == round_grant && env.cycle - start < 1000);
      if (total != round_grant + 1) begin
        fail_and_finish($sformatf("%0d grants after %0d released fills, expected %0d", total,
                                  round_grant + 1, round_grant + 1));
        return;
      end
      env.wait_cycles(GRANT_SPACING);
    end
    env.mem[slice].hold_reads = 0;
    foreach (granted[port]) begin
      if (env.port[port].grant_cycles[slice][0].size() != 0 &&
          env.port[port].grant_cycles[slice][0][$] > last_grant)
        last_grant = env.port[port].grant_cycles[slice][0][$];
      if (env.port[port].grant_cycles[slice][0].size() != granted[port] + 1)
        fail($sformatf("port %0d granted %0d READ credits of slice %0d, expected 1", port,
                       env.port[port].grant_cycles[slice][0].size() - granted[port], slice));
    end
  endtask

  // EXPECTATION
  // Taken from the cycles seen at the port once the credited read's handshake is known,
  // before its response can arrive
  task classify(int unsigned index);
    lgn_tb_request request = attempts[index].request;
    while (request.accept_cycle < 0 || !request.credited) begin
      if (request.done) return;
      env.wait_cycles(1);
    end
    attempts[index].seen = request.accept_cycle - request.grant_cycle;
    attempts[index].keep = attempts[index].seen <= KEEP_LIMIT;
    attempts[index].lose = attempts[index].seen >= LOSE_FROM;
    if (attempts[index].lose) request.expect_error = 1'b1;
    else if (!attempts[index].keep) request.check = 0;
  endtask

  // The contended read waits in front of the slice after its handshake, either behind
  // legal writes of every other port or behind ERRORs of its own port.
  //
  // In the first case one full-line write of the read's own port goes to the slice alone
  // just before, which leaves the slice's round-robin pointer just past that port. The
  // seven other ports' first writes have both transfers queued a cycle before the read's
  // header, so every one of them is taken before it, at two cycles each. Without the write
  // in front the pointer is wherever the previous request left it, and the read can go
  // ahead of most of them.
  //
  // In the second case the port sends illegal requests just before the read and holds its
  // response ready low, so it has no refusal room at the slice and the read stays in the
  // distributor until the hold ends. Another port's refusals hold back only that port, so
  // the held port's ERRORs are load beside it.
  task contend(attempt_t attempt, longint grant);
    longint offer = grant + attempt.offset;
    if (attempt.contention == 2) begin
      env.port[attempt.port].response_ready_percent = 0;
      env.port[HELD_PORT].response_ready_percent = 0;
      for (int unsigned index = 0; index < OWN_ERRORS; index++) begin
        lgn_tb_request request = lgn_tb_request::make(4'hC, lgn_env::addr_of(fresh_line()), 0, 0);
        request.not_before = offer - 30;
        env.port[attempt.port].send(request);
      end
      for (int unsigned index = 0; index < HELD_ERRORS; index++) begin
        lgn_tb_request request = lgn_tb_request::make(4'hC, lgn_env::addr_of(fresh_line()), 0, 0);
        request.not_before = offer - 30;
        env.port[HELD_PORT].send(request);
      end
      while (env.cycle < offer + HELD_AFTER) env.wait_cycles(1);
      env.port[attempt.port].response_ready_percent = 100;
      env.port[HELD_PORT].response_ready_percent = 100;
      return;
    end
    competitors.delete();
    prime = lgn_tb_request::make_write(lgn_env::addr_of(fresh_line()), 63, 0);
    prime.not_before = offer - PRIME_LEAD;
    env.port[attempt.port].send(prime);
    for (int unsigned port = 0; port < lgn_pkg::NUM_PORTS; port++) begin
      if (port == attempt.port) continue;
      for (int unsigned index = 0; index < COMPETITORS; index++) begin
        lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(fresh_line()), 63, 0);
        request.not_before = offer - WRITE_LEAD;
        env.port[port].send(request);
        competitors.push_back(request);
      end
    end
  endtask

  // VERDICT
  task judge(int unsigned index, longint grant);
    attempt_t attempt;
    lgn_tb_request request = attempts[index].request;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    int unsigned others;  // events of the held illegal requests
    string beside[3] = '{"", " behind writes of every other port",
                         " behind its own port's held ERRORs"};
    while (!request.done && env.cycle < grant + attempts[index].offset + 2000) env.wait_cycles(1);
    env.wait_cycles(20);
    attempt = attempts[index];
    others = (attempt.contention == 2) ? HELD_ERRORS + OWN_ERRORS : 0;
    env.regs.read_record(0, 0, valid, code, count, info);
    env.regs.clear_record(0, 0);
    if (!request.done) begin
      fail($sformatf("%s: no response to the credited read", request.describe()));
      return;
    end
    lgn_report::info($sformatf(
                     "port %0d: credited read offered %0d cycles after its grant, handshake after %0d%s, %s",
                     attempt.port,
                     attempt.offset,
                     attempt.seen,
                     beside[attempt.contention],
                     request.rtype.name()
                     ));
    if (attempt.seen < 0) begin
      fail($sformatf("%s: answered %s before a credited handshake", request.describe(),
                     request.rtype.name()));
      return;
    end
    if (attempt.keep) begin
      kept++;
      if (request.rtype != RSP_DATA)
        fail($sformatf(
             "%s: handshake %0d cycles after its grant pulse, %s, expected the reservation to be used",
             request.describe(),
             attempt.seen,
             request.rtype.name()
             ));
      if (count != others)
        fail($sformatf(
             "%s: handshake %0d cycles after its grant pulse, %0d request errors logged (first %s), expected %0d",
             request.describe(),
             attempt.seen,
             count,
             code.name(),
             others
             ));
    end else if (attempt.lose) begin
      lost++;
      if (request.rtype != RSP_ERROR)
        fail($sformatf(
             "%s: handshake %0d cycles after its grant pulse, %s, expected ERROR without a reservation",
             request.describe(),
             attempt.seen,
             request.rtype.name()
             ));
      if (count != others + 2)
        fail($sformatf(
             "%s: %0d request errors logged, expected the time-out and ERR_REQ_CREDIT beside %0d",
             request.describe(),
             count,
             others
             ));
      else if (others == 0) check_first(attempt, code, info);
    end
  endtask

  // The record holds the first of the two events, which may be either
  function void check_first(attempt_t attempt, lgn_err_code_e code, logic [51:0] info);
    lgn_tb_request request = attempt.request;
    if (code == ERR_REQ_RSV_TIMEOUT) begin
      if (info != 52'(attempt.port))
        fail($sformatf("%s: time-out logged with info %h, expected port %0d READ",
                       request.describe(), info, attempt.port));
    end else if (code == ERR_REQ_CREDIT) begin
      if (info != 52'(request.addr))
        fail($sformatf("%s: ERR_REQ_CREDIT logged with info %h", request.describe(), info));
    end else begin
      fail($sformatf("%s: first request error %s, expected the time-out or ERR_REQ_CREDIT",
                     request.describe(), code.name()));
    end
  endfunction

  // CASE REACHED
  // The contended read's arrival at the slice is taken as its AR less the fastest
  // handshake-to-AR time of the round's uncontended credited reads
  function void check_wait();
    longint unloaded = -1;
    foreach (attempts[index]) begin
      lgn_tb_request request = attempts[index].request;
      if (attempts[index].contention != 0 || !attempts[index].keep) continue;
      if (!ar_cycle.exists(request.line()) || request.accept_cycle < 0) continue;
      if (unloaded < 0 || ar_cycle[request.line()] - request.accept_cycle < unloaded)
        unloaded = ar_cycle[request.line()] - request.accept_cycle;
    end
    foreach (attempts[index]) begin
      lgn_tb_request request = attempts[index].request;
      longint ar;
      longint waited;
      if (attempts[index].contention == 0) continue;
      ar = ar_cycle.exists(request.line()) ? ar_cycle[request.line()] : -1;
      if (unloaded < 0 || ar < 0 || attempts[index].seen < 0) begin
        fail($sformatf("%s: no AR of the contended read or of an uncontended one to compare",
                       request.describe()));
        continue;
      end
      waited = ar - request.accept_cycle - unloaded;
      lgn_report::info($sformatf(
                       "port %0d: contended read's AR %0d cycles after its handshake, unloaded %0d, so it waited %0d cycles and reached the slice %0d cycles after its grant",
                       attempts[index].port,
                       ar - request.accept_cycle,
                       unloaded,
                       waited,
                       attempts[index].seen + waited
                       ));
      if (attempts[index].contention == 1) report_writes(request);
      if (!attempts[index].keep || attempts[index].seen + waited <= KEEP_LIMIT)
        fail($sformatf(
             "case not reached: the contended read's handshake came %0d and its arrival at the slice %0d cycles after its grant, expected at most %0d and later than %0d",
             attempts[index].seen, attempts[index].seen + waited, KEEP_LIMIT, KEEP_LIMIT));
    end
  endfunction

  // Write handshakes before the contended read's
  function void report_writes(lgn_tb_request read);
    longint first = -1;
    longint latest = -1;
    foreach (competitors[index]) begin
      longint accepted = competitors[index].accept_cycle;
      if (accepted < 0) continue;
      if (first < 0 || accepted < first) first = accepted;
      if (index % COMPETITORS == 0 && accepted > latest) latest = accepted;
    end
    lgn_report::info($sformatf(
                     "own port's write %0d cycles before the contended read's handshake, other ports' first writes %0d to %0d",
                     read.accept_cycle - prime.accept_cycle, read.accept_cycle - first,
                     read.accept_cycle - latest));
    if (prime.accept_cycle < 0 || first < 0 || latest < 0)
      fail($sformatf("%s: a write in front of it had no handshake", read.describe()));
  endfunction

  task round(int unsigned round_index, longint offsets[lgn_pkg::NUM_PORTS],
             int unsigned contention);
    longint last_grant;
    int unsigned order[$];
    bit ordered[lgn_pkg::NUM_PORTS];
    lgn_report::info($sformatf("round %0d in slice %0d", round_index, slice));
    attempts.delete();
    fill_and_retry(offsets, contention);
    env.regs.clear_record(0, 0);
    foreach (attempts[index]) begin
      automatic int unsigned position = index;
      fork
        classify(position);
      join_none
    end
    grant_one_by_one(last_grant);
    if (lgn_report::finish_requested) return;

    // Attempts in the order of their grants
    for (int unsigned grant_index = 0; grant_index < lgn_pkg::NUM_PORTS; grant_index++) begin
      longint earliest = -1;
      int unsigned chosen = 0;
      foreach (attempts[index]) begin
        longint grant = env.port[attempts[index].port].grant_cycles[slice][0][$];
        if (ordered[index]) continue;
        if (earliest < 0 || grant < earliest) begin
          earliest = grant;
          chosen = index;
        end
      end
      order.push_back(chosen);
      ordered[chosen] = 1'b1;
    end
    foreach (order[position]) begin
      int unsigned index = order[position];
      longint grant = env.port[attempts[index].port].grant_cycles[slice][0][$];
      if (attempts[index].contention != 0) begin
        while (env.cycle < grant + attempts[index].offset - 40) env.wait_cycles(1);
        contend(attempts[index], grant);
      end
      judge(index, grant);
    end
    check_wait();

    // No used reservation times out later, and every port is idle
    while (env.cycle < last_grant + RSV_TIMEOUT + 200) env.wait_cycles(1);
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
    env.regs.check_record(0, 0, $sformatf("request record at the end of round %0d", round_index),
                          -1, 0);
  endtask
endclass
