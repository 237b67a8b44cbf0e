// Answer time of one port at a slice while another port floods that slice with ERRORs
class lgn_test_rsp_reject_room extends lgn_test;
  // The slice's round-robin lets at most one one-transfer request of the flooding port go
  // ahead of each probe, so a probe may take this much longer than alone
  localparam longint FLOOD_ALLOWANCE = 2;
  localparam longint PROBE_LIMIT = 400;  // a probe unanswered this long ends the test
  localparam int unsigned PROBES = 24;  // in each phase
  localparam int unsigned GAP_MIN = 6;
  localparam int unsigned GAP_MAX = 30;
  localparam int unsigned FLOOD_LEAD = 120;
  localparam int unsigned RESIDENT = 4;
  localparam int unsigned SET_BASE = 64;
  localparam int unsigned FRESH_SET_BASE = 160;
  localparam int unsigned STREAM_DEPTH = 8;  // reads the flooding port keeps open when busy
  localparam int unsigned SPLIT_PERCENT = 35;  // of the split flood sent to the other slice
  localparam int unsigned SLOW_READY_PERCENT = 50;

  typedef struct {
    int unsigned count;
    longint shortest;
    longint longest;
    longint total;
  } summary_t;

  string variant;
  string probe_kind;
  // Flood modes: busy also takes read hits of another slice, split sends part of the flood
  // to another slice, slow holds the flooding port's response ready low half the time
  string mode;
  bit busy;
  int unsigned slice;
  int unsigned stream_slice;
  lgn_hit_stream stream;
  int unsigned flood_port;
  int unsigned probe_port;
  line_addr_t resident[$];
  int unsigned next_set;

  bit flooding;
  longint flood_start;
  longint flood_end;
  lgn_tb_request flood_sent[$];

  summary_t alone;
  summary_t beside;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
    mode = "";
    probe_kind = variant;
    for (int index = 0; index < variant.len(); index++) begin
      if (variant[index] == "_") begin
        mode = variant.substr(0, index - 1);
        probe_kind = variant.substr(index + 1, variant.len() - 1);
        break;
      end
    end
    busy = mode == "busy";
  endfunction

  function line_addr_t fresh_line(int unsigned target);
    line_addr_t line = env.line_in(target, FRESH_SET_BASE + next_set % 64, 0, 16384 + next_set);
    next_set++;
    return line;
  endfunction

  function lgn_tb_request illegal_request(int unsigned target);
    lgn_tb_request request = lgn_tb_request::make(
        4'(lgn_random::range(3, 15)), lgn_env::addr_of(fresh_line(target)), 0, 0);
    request.expect_error = 1'b1;
    return request;
  endfunction

  function lgn_tb_request probe_request();
    if (probe_kind == "hit")
      return lgn_tb_request::make_read(
          lgn_env::addr_of(resident[lgn_random::range(0, RESIDENT - 1)]), 63, 0);
    return illegal_request(slice);
  endfunction

  static function summary_t empty_summary();
    summary_t summary;
    summary.count = 0;
    summary.shortest = -1;
    summary.longest = -1;
    summary.total = 0;
    return summary;
  endfunction

  static function void tally(ref summary_t summary, input longint wait_cycles);
    summary.count++;
    if (summary.shortest < 0 || wait_cycles < summary.shortest) summary.shortest = wait_cycles;
    if (wait_cycles > summary.longest) summary.longest = wait_cycles;
    summary.total += wait_cycles;
  endfunction

  static function string describe_summary(summary_t summary);
    return $sformatf("%0d probes, %0d to %0d cycles (mean %0d)", summary.count, summary.shortest,
                     summary.longest, summary.count ? summary.total / summary.count : 0);
  endfunction

  virtual task run();
    int unsigned ports[$];
    int unsigned reads_before;
    if ((probe_kind != "error" && probe_kind != "hit") ||
        (mode != "" && mode != "busy" && mode != "split" && mode != "slow")) begin
      fail($sformatf("unknown variant %s", variant));
      return;
    end
    env.cycle_limit = longint'(env.sets) + 5000;
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    lgn_test_rsp_retry::shuffled(lgn_pkg::NUM_PORTS, ports);
    flood_port = ports[0];
    probe_port = ports[1];
    stream_slice = (slice + lgn_random::range(1, lgn_pkg::NUM_SLICES - 1)) % lgn_pkg::NUM_SLICES;
    alone = empty_summary();
    beside = empty_summary();

    env.wait_ready();
    lgn_report::info($sformatf("%s probes from port %0d, ERROR flood from port %0d, slice %0d",
                               probe_kind, probe_port, flood_port, slice));
    if (busy)
      lgn_report::info($sformatf("port %0d also takes read hits of slice %0d", flood_port,
                                 stream_slice));
    if (mode == "split")
      lgn_report::info($sformatf("%0d%% of the flood goes to slice %0d", SPLIT_PERCENT,
                                 stream_slice));
    if (mode == "slow")
      lgn_report::info($sformatf("port %0d response ready %0d%% during the flood", flood_port,
                                 SLOW_READY_PERCENT));

    // Resident lines
    for (int unsigned set = 0; set < RESIDENT; set++) begin
      line_addr_t line = env.line_in(slice, SET_BASE + set, 0);
      resident.push_back(line);
      env.port[probe_port].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    end
    stream = new();
    stream.port = flood_port;
    stream.slice = stream_slice;
    stream.depth = STREAM_DEPTH;
    stream.one_beat = 0;
    if (busy) begin
      for (int unsigned set = 0; set < RESIDENT; set++) begin
        line_addr_t line = env.line_in(stream_slice, SET_BASE + set, 0);
        stream.lines.push_back(line);
        env.port[flood_port].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      end
    end
    env.port[probe_port].wait_idle();
    env.port[flood_port].wait_idle();
    env.wait_memory_quiet(100);
    reads_before = memory_reads();

    // Probe port alone
    probe_phase(alone, "alone");
    if (lgn_report::finish_requested) return;
    lgn_report::info($sformatf("alone: %s, T0 %0d", describe_summary(alone), alone.longest));

    // Probe port beside the flood
    env.port[flood_port].max_outstanding = 160;
    flooding = 1'b1;
    flood_start = env.cycle;
    fork
      flood();
    join_none
    env.wait_cycles(FLOOD_LEAD);
    probe_phase(beside, "beside the flood");
    flooding = 0;
    flood_end = env.cycle;
    if (lgn_report::finish_requested) return;
    env.wait_ports_idle(2000);
    stream.top_up(env);

    if (memory_reads() != reads_before)
      fail($sformatf("%0d memory reads after loading, every probe read should hit",
                     memory_reads() - reads_before));
    report_flood();
    if (busy) begin
      lgn_report::info($sformatf("port %0d: %0d read hits of slice %0d beside the flood",
                                 flood_port, stream.hits, stream_slice));
      if (stream.hits == 0 || stream.retried() != 0)
        fail($sformatf("port %0d: %0d read hits of slice %0d, %0d retried", flood_port,
                       stream.hits, stream_slice, stream.retried()));
    end
    lgn_report::info($sformatf("beside the flood: %s, bound T0 + %0d = %0d",
                               describe_summary(beside), FLOOD_ALLOWANCE,
                               alone.longest + FLOOD_ALLOWANCE));
  endtask

  // Illegal requests to the slice as fast as the port takes them
  task flood();
    stream.running = busy;
    if (mode == "slow") env.port[flood_port].response_ready_percent = SLOW_READY_PERCENT;
    while (flooding) begin
      stream.top_up(env);
      while (env.port[flood_port].pending.size() < 2) begin
        lgn_tb_request request = illegal_request(
            (mode == "split" && lgn_random::percent(SPLIT_PERCENT)) ? stream_slice : slice);
        env.port[flood_port].send(request);
        flood_sent.push_back(request);
      end
      env.wait_cycles(1);
    end
    stream.running = 0;
    env.port[flood_port].response_ready_percent = 100;
  endtask

  // One probe at a time, a random gap after each answer. The answer is the first response
  // transfer, ERROR or the first DATA beat.
  task probe_phase(ref summary_t summary, input string phase);
    for (int unsigned index = 0; index < PROBES; index++) begin
      lgn_tb_request request = probe_request();
      longint answer;
      longint wait_cycles;
      lgn_rsp_type_e wanted = (probe_kind == "hit") ? RSP_DATA : RSP_ERROR;
      env.port[probe_port].send(request);
      while (request.accept_cycle < 0 || (request.first_beat_cycle < 0 && !request.done)) begin
        env.wait_cycles(1);
        if (request.accept_cycle >= 0 && env.cycle - request.accept_cycle > PROBE_LIMIT) begin
          lgn_report::fail_and_finish($sformatf("%s (%s): no answer %0d cycles after its handshake",
                                                request.describe(), phase, PROBE_LIMIT));
          return;
        end
      end
      while (!request.done) env.wait_cycles(1);
      answer = (request.first_beat_cycle >= 0) ? request.first_beat_cycle : request.done_cycle;
      wait_cycles = answer - request.accept_cycle;
      if (request.rtype != wanted || request.retries != 0)
        fail($sformatf("%s (%s): answered %s after %0d retries, expected %s", request.describe(),
                       phase, request.rtype.name(), request.retries, wanted.name()));
      if (phase != "alone" && wait_cycles > alone.longest + FLOOD_ALLOWANCE)
        fail($sformatf(
             "%s (%s): answered %0d cycles after its handshake, alone at most %0d, bound %0d",
             request.describe(), phase, wait_cycles, alone.longest,
             alone.longest + FLOOD_ALLOWANCE));
      tally(summary, wait_cycles);
      env.wait_cycles(lgn_random::range(GAP_MIN, GAP_MAX));
    end
  endtask

  // The flood kept its port busy, and each of its ERRORs came within 64 + S
  function void report_flood();
    lgn_requester requester = env.port[flood_port];
    int unsigned taken = 0;
    int unsigned answered = 0;
    longint longest = -1;
    foreach (flood_sent[index]) begin
      lgn_tb_request request = flood_sent[index];
      if (request.accept_cycle < 0) continue;
      if (request.accept_cycle < flood_end) taken++;
      if (!request.done) begin
        fail($sformatf("%s: flood request never answered", request.describe()));
        continue;
      end
      answered++;
      if (request.rtype != RSP_ERROR)
        fail($sformatf("%s: flood request answered %s", request.describe(), request.rtype.name()));
      if (request.done_cycle - request.accept_cycle > longest)
        longest = request.done_cycle - request.accept_cycle;
    end
    lgn_report::info($sformatf(
                     "port %0d: %0d illegal requests taken in %0d cycles, slowest ERROR %0d cycles, %0d answers judged against 64 + S",
                     flood_port, taken, flood_end - flood_start, longest,
                     requester.answers_judged[1]));
    // A flood that hardly ran would leave the probes unchallenged
    if (taken < PROBES * 2)
      fail($sformatf("port %0d: only %0d illegal requests taken in %0d cycles of flood",
                     flood_port, taken, flood_end - flood_start));
    if (requester.answers_judged[1] < answered)
      fail($sformatf("port %0d: %0d ERRORs judged against 64 + S for %0d answered", flood_port,
                     requester.answers_judged[1], answered));
  endfunction
endclass
