// RETRY and ERROR time of a request queued behind other slices' turns at its port
class lgn_test_rsp_reject_path extends lgn_test;
  localparam longint ANSWER_BOUND = 64;  // plus S
  localparam longint LATE_LIMIT = 1500;  // a late answer is still waited for, to report its time
  localparam int unsigned PROBE_PORT = 0;
  localparam int unsigned SET_BASE = 64;
  localparam int unsigned FRESH_SET_BASE = 320;
  localparam int unsigned PROBE_LINES = 8;  // per slice
  localparam int unsigned WRITE_LINES = 8;  // per writing port and slice
  localparam int unsigned WARM_UP = 40;
  localparam int unsigned FILLERS = 58;  // every tracker the READ class may take, held

  typedef enum {
    FOLLOW,  // every writer streams to A, then B, then C, switched as the probe's requests move
    ROTATE,  // every writer sends to A, B and C in turn
    SCATTER,  // every write to one of the three, picked at random
    FOCUS  // every writer streams to C
  } pattern_e;

  typedef struct {
    lgn_tb_request request;
    lgn_rsp_type_e wanted;
    string what;
    string group;
    longint accepted;  // header handshake of the first attempt
    longint stalls_at_accept;
    longint wait_cycles;
    longint stalls;
    bit judged;
  } probe_t;

  typedef struct {
    int unsigned count;
    int unsigned over;
    longint shortest;
    longint longest;
    longint total;
    string longest_text;
  } summary_t;

  string variant;
  int unsigned slices[3];  // A, B and C
  line_addr_t probe_lines[3][$];
  line_addr_t write_lines[lgn_pkg::NUM_PORTS][3][$];
  int unsigned write_next[lgn_pkg::NUM_PORTS][3];
  int unsigned rotate_next[lgn_pkg::NUM_PORTS];
  lgn_tb_request fillers[$];
  probe_t probes[$];
  summary_t summaries[string];
  string groups[$];

  // Writers of the current trial
  bit writing;
  pattern_e pattern;
  longint launch;  // cycle of the probe's three requests, for FOLLOW
  longint switch_b;  // FOLLOW targets B from launch + switch_b
  longint switch_c;  // and C from launch + switch_c
  int unsigned writes_sent;
  int unsigned walks;
  bit walking;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  virtual task run();
    int unsigned order[$];
    if (variant != "reads" && variant != "writes" && variant != "retry" && variant != "walk" &&
        variant != "scrub") begin
      fail($sformatf("unknown variant %s", variant));
      return;
    end
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    lgn_test_rsp_retry::shuffled(lgn_pkg::NUM_SLICES, order);
    foreach (slices[index]) slices[index] = order[index];
    foreach (env.port[port]) env.port[port].hold_while_owed = 0;
    env.port[PROBE_PORT].max_outstanding = 96;

    env.wait_ready();
    lgn_report::info($sformatf("%s: probes from port %0d to slices %0d, %0d and %0d, writes from ports 1 to 7",
                               variant, PROBE_PORT, slices[0], slices[1], slices[2]));
    load_lines();
    if (variant == "retry") fill();
    if (lgn_report::finish_requested) return;
    if (variant == "scrub") env.regs.set_scrub(1);
    if (variant == "walk") begin
      walking = 1'b1;
      fork
        walk();
      join_none
    end

    // Trials
    for (int first = -30; first <= 10; first += 10)
      for (int gap = 5; gap <= 20; gap += 5) begin
        trial(FOLLOW, 0, first, first + gap);
        if (lgn_report::finish_requested) return;
      end
    for (int unsigned phase = 0; phase < 12; phase++) begin
      trial(ROTATE, phase, 0, 0);
      if (lgn_report::finish_requested) return;
    end
    for (int unsigned phase = 0; phase < 12; phase++) begin
      trial(SCATTER, phase, 0, 0);
      if (lgn_report::finish_requested) return;
    end
    for (int unsigned phase = 0; phase < 12; phase++) begin
      trial(FOCUS, phase, 0, 0);
      if (lgn_report::finish_requested) return;
    end

    if (variant == "scrub") env.regs.set_scrub(0);
    if (variant == "walk") begin
      walking = 0;
      wait fork;
      lgn_report::info($sformatf("%0d cleans of every line ran beside the trials", walks));
    end
    if (variant == "retry") release_fill();
    report_groups();
  endtask

  // SETUP
  // Lines of the probe port and of every writer made resident in A, B and C
  task load_lines();
    foreach (slices[target]) begin
      for (int unsigned set = 0; set < PROBE_LINES; set++) begin
        line_addr_t line = env.line_in(slices[target], SET_BASE + set, 0);
        probe_lines[target].push_back(line);
        env.port[PROBE_PORT].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      end
      for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++) begin
        for (int unsigned index = 0; index < WRITE_LINES; index++) begin
          line_addr_t line = env.line_in(slices[target], SET_BASE + 16 * port + index, 0);
          write_lines[port][target].push_back(line);
          env.port[port].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
        end
      end
    end
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
  endtask

  // The READ share of C held by misses whose fills wait, so every uncredited read of C is
  // retried while the writers keep the four WRITE trackers of the class reserve
  task fill();
    int unsigned target = slices[2];
    longint start = env.cycle;
    for (int unsigned index = 0; index < FILLERS; index++) begin
      line_addr_t line = env.line_in(target, FRESH_SET_BASE + index, 0, 16384);
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.mem[target].held_fills[line] = 1'b1;
      env.port[PROBE_PORT].send(request);
      fillers.push_back(request);
    end
    foreach (fillers[index])
      while (fillers[index].accept_cycle < 0 && env.cycle - start < 2000) env.wait_cycles(1);
    env.wait_cycles(100);
    foreach (fillers[index]) begin
      if (fillers[index].accept_cycle < 0)
        lgn_report::fail_and_finish($sformatf("%s: filler not accepted", fillers[index].describe()));
      else if (fillers[index].retries != 0 || fillers[index].done)
        lgn_report::fail_and_finish($sformatf("%s: filler answered %s, expected it held",
                                              fillers[index].describe(),
                                              fillers[index].retries ? "RETRY" : "early"));
    end
    lgn_report::info($sformatf("%0d reads of slice %0d held behind their fills", FILLERS, target));
  endtask

  task release_fill();
    env.mem[slices[2]].held_fills.delete();
    env.port[PROBE_PORT].wait_idle();
    foreach (fillers[index])
      if (fillers[index].rtype != RSP_DATA)
        fail($sformatf("%s: filler answered %s", fillers[index].describe(),
                       fillers[index].rtype.name()));
    foreach (probes[index])
      if (probes[index].request.rtype != RSP_DATA)
        fail($sformatf("%s: resent with a credit, answered %s", probes[index].request.describe(),
                       probes[index].request.rtype.name()));
  endtask

  // Cleans of every line, one after another while the trials run
  task walk();
    bit slverr;
    while (walking) begin
      env.regs.maintenance(lgn_pkg::MT_OP_CLEAN, lgn_pkg::MT_SCOPE_ALL, 0, '0,
                           env.regs.maint_limit(), slverr);
      if (slverr) begin
        fail("clean of every line refused");
        return;
      end
      walks++;
    end
  endtask

  // TRIALS
  function string pattern_name(pattern_e value);
    case (value)
      FOLLOW: return "writers follow the probe";
      ROTATE: return "writers rotate over the slices";
      SCATTER: return "writers scatter over the slices";
      default: return "writers stream to C";
    endcase
  endfunction

  function lgn_tb_request illegal_to(int unsigned target, output string what);
    line_addr_t line = env.line_in(target, SET_BASE + PROBE_LINES + lgn_random::range(0, 7), 0,
                                   16384);
    lgn_tb_request request;
    case (lgn_random::range(0, 2))
      0: begin
        request = lgn_tb_request::make(4'(lgn_random::range(3, 15)), lgn_env::addr_of(line), 63, 0);
        what = $sformatf("opcode %0d", request.opcode);
      end
      1: begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, lgn_random::range(16, 255));
        what = $sformatf("partition %0d", request.part);
      end
      default: begin
        int unsigned offset = lgn_random::range(33, 63);
        request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset),
                                            lgn_random::range(64 - offset, 63), 0);
        what = "range across the line";
      end
    endcase
    return request;
  endfunction

  // Two requests of the probe port to A and B, then the probe to C. Beside maintenance
  // all three go to C, the shape that gave the longest waits without it.
  function void send_probe(string group);
    probe_t probe;
    string what;
    bit same_slice = variant == "walk" || variant == "scrub";
    for (int unsigned target = 0; target < 2; target++) begin
      line_addr_t line = probe_lines[same_slice ? 2 : target][lgn_random::range(0, PROBE_LINES - 1)];
      if (variant == "writes")
        env.port[PROBE_PORT].send(lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0));
      else env.port[PROBE_PORT].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    end
    if (variant == "retry") begin
      line_addr_t line = probe_lines[2][lgn_random::range(0, PROBE_LINES - 1)];
      probe.request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      probe.wanted = RSP_RETRY;
      what = "legal read";
    end else begin
      probe.request = illegal_to(slices[2], what);
      probe.wanted = RSP_ERROR;
    end
    probe.what = what;
    probe.group = group;
    probe.accepted = -1;
    probe.wait_cycles = -1;
    probe.judged = 0;
    env.port[PROBE_PORT].send(probe.request);
    probes.push_back(probe);
    if (!summaries.exists(group)) begin
      summary_t fresh;
      fresh.count = 0;
      fresh.over = 0;
      fresh.shortest = -1;
      fresh.longest = -1;
      fresh.total = 0;
      fresh.longest_text = "";
      summaries[group] = fresh;
      groups.push_back(group);
    end
  endfunction

  function bit probe_settled();
    foreach (probes[index]) if (!probes[index].judged) return 1'b0;
    return 1'b1;
  endfunction

  // The probe port's two requests ahead of the probe are answered, and the probe too
  // unless it waits for a grant
  function bit probe_port_settled();
    if (variant != "retry") return !env.port[PROBE_PORT].busy();
    return env.port[PROBE_PORT].pending.size() == 0 && env.port[PROBE_PORT].current == null &&
        env.port[PROBE_PORT].outstanding_count() == FILLERS;
  endfunction

  function bit writers_busy();
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      if (env.port[port].busy()) return 1'b1;
    return 1'b0;
  endfunction

  task trial(pattern_e kind, int unsigned phase, int first, int second);
    longint start = env.cycle;
    int unsigned index = probes.size();
    pattern = kind;
    switch_b = first;
    switch_c = second;
    launch = start + WARM_UP + phase;
    if (kind == FOLLOW) launch = start + WARM_UP + ((first < 0) ? -first : 0);
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      rotate_next[port] = (phase % 2) ? port % 3 : 0;

    writing = 1'b1;
    while (env.cycle < launch) step();
    send_probe(pattern_name(kind));
    while (!probe_settled() || !probe_port_settled()) begin
      step();
      if (lgn_report::finish_requested) return;
    end
    writing = 0;
    while (writers_busy()) begin
      step();
      if (lgn_report::finish_requested) return;
    end
    lgn_report::info($sformatf(
                     "%s (%0d, %0d, %0d): %s to the %s %0d cycles after its handshake (S %0d), %0d writes sent",
                     pattern_name(kind), phase, first, second, probes[index].wanted.name(),
                     probes[index].what,
                     probes[index].wait_cycles, probes[index].stalls, writes_sent));
  endtask

  function int unsigned writer_target(int unsigned port);
    int unsigned target;
    case (pattern)
      FOLLOW: begin
        longint offset = env.cycle - launch;
        target = (offset < switch_b) ? 0 : (offset < switch_c) ? 1 : 2;
      end
      ROTATE: begin
        target = rotate_next[port];
        rotate_next[port] = (rotate_next[port] + 1) % 3;
      end
      SCATTER: target = lgn_random::range(0, 2);
      default: target = 2;
    endcase
    return target;
  endfunction

  // One write a port kept ready, so its target is picked a cycle before it is offered
  task step();
    if (writing) begin
      for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++) begin
        if (env.port[port].pending.size() == 0) begin
          int unsigned target = writer_target(port);
          line_addr_t line = write_lines[port][target][write_next[port][target]];
          write_next[port][target] = (write_next[port][target] + 1) % WRITE_LINES;
          env.port[port].send(lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0));
          writes_sent++;
        end
      end
    end
    judge();
    env.wait_cycles(1);
  endtask

  // VERDICT
  // Called once a cycle after the ports have sampled it, so a probe is judged in the cycle
  // of its answer and S counts the cycles from its handshake to its answer
  function void judge();
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      longint answer = -1;
      longint stalls;
      longint bound;
      if (probes[index].judged) continue;
      if (probes[index].accepted < 0) begin
        if (request.accept_cycle < 0) continue;
        probes[index].accepted = request.accept_cycle;
        probes[index].stalls_at_accept = request.stalls_at_accept;
      end
      stalls = lgn_report::stall_cycles - probes[index].stalls_at_accept;
      bound = ANSWER_BOUND + stalls;
      if (request.retries != 0) answer = request.retry_cycle;
      else if (request.done) answer = request.done_cycle;
      if (answer >= 0) begin
        lgn_rsp_type_e seen = (request.retries != 0) ? RSP_RETRY : request.rtype;
        probes[index].judged = 1'b1;
        probes[index].wait_cycles = answer - probes[index].accepted;
        probes[index].stalls = stalls;
        if (seen != probes[index].wanted)
          fail($sformatf("%s: %s, expected %s", request.describe(), seen.name(),
                         probes[index].wanted.name()));
        if (probes[index].wait_cycles > bound)
          fail($sformatf("%s (%s) to slice %0d: %s %0d cycles after its handshake, bound %0d (S %0d)",
                         request.describe(), probes[index].group, request.slice(), seen.name(),
                         probes[index].wait_cycles, bound, stalls));
        tally(probes[index], bound);
      end else if (env.cycle - probes[index].accepted > bound + LATE_LIMIT) begin
        probes[index].judged = 1'b1;
        probes[index].stalls = stalls;
        tally(probes[index], bound);
        lgn_report::fail_and_finish($sformatf(
                                    "%s (%s) to slice %0d: no answer %0d cycles after its handshake, bound %0d (S %0d)",
                                    request.describe(), probes[index].group, request.slice(),
                                    env.cycle - probes[index].accepted, bound, stalls));
      end
    end
  endfunction

  function void tally(probe_t probe, longint bound);
    summary_t summary = summaries[probe.group];
    summary.count++;
    if (probe.wait_cycles < 0 || probe.wait_cycles > bound) summary.over++;
    if (probe.wait_cycles >= 0) begin
      if (summary.shortest < 0 || probe.wait_cycles < summary.shortest)
        summary.shortest = probe.wait_cycles;
      if (probe.wait_cycles > summary.longest) begin
        summary.longest = probe.wait_cycles;
        summary.longest_text = $sformatf("accepted in cycle %0d", probe.accepted);
      end
      summary.total += probe.wait_cycles;
    end
    summaries[probe.group] = summary;
  endfunction

  function void report_groups();
    longint worst = -1;
    int unsigned over = 0;
    foreach (groups[index]) begin
      summary_t summary = summaries[groups[index]];
      lgn_report::info($sformatf("%s: %0d probes, %0d to %0d cycles (mean %0d), %0d over 64 + S, longest %s",
                                 groups[index], summary.count, summary.shortest, summary.longest,
                                 summary.count ? summary.total / summary.count : 0, summary.over,
                                 summary.longest_text));
      if (summary.longest > worst) worst = summary.longest;
      over += summary.over;
    end
    lgn_report::info($sformatf("%s: worst %0d cycles from the probe's handshake to its %s, %0d of %0d over 64 + S",
                               variant, worst, (variant == "retry") ? "RETRY" : "ERROR", over,
                               probes.size()));
    foreach (probes[index])
      if (!probes[index].judged)
        fail($sformatf("%s (%s): never answered", probes[index].request.describe(),
                       probes[index].group));
  endfunction
endclass
