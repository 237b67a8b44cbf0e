// ERROR time of illegal requests beside contending traffic at the ports
class lgn_test_rsp_contend extends lgn_test;
  localparam longint ANSWER_BOUND = 64;  // plus S
  localparam longint LATE_LIMIT = 2000;  // a late answer is still waited for, to report its time
  localparam int unsigned SET_BASE = 64;
  localparam int unsigned WRITE_LINES = 12;  // per writing port
  localparam int unsigned WARM_UP = 24;  // writes ahead of the first read of a round
  localparam int unsigned OFFSETS = 16;
  localparam int unsigned READ_LINES = 2;  // per slice, read during the flood
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned QUIET_PROBES = 4;
  localparam int unsigned FLOOD_CYCLES = 1500;
  localparam int unsigned FLOOD_PORT = 0;
  localparam int unsigned SIDE_PORT = 3;

  typedef struct {
    lgn_tb_request request;
    string group;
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
    longint most_stalls;
  } summary_t;

  string variant;
  int unsigned slice;
  probe_t probes[$];
  summary_t summaries[string];
  string groups[$];

  // Writers of the contend case
  line_addr_t write_lines[lgn_pkg::NUM_PORTS][$];
  int unsigned write_next[lgn_pkg::NUM_PORTS];
  bit writing;
  int unsigned writes_sent;
  int unsigned write_cycles;
  lgn_tb_request writes[$];

  // Reads of the flood case
  line_addr_t read_lines[$];
  int unsigned read_next;
  lgn_tb_request open_reads[$];
  lgn_tb_request flood_reads[$];
  int unsigned illegal_slice;
  bit flooding;
  longint flood_start;
  int unsigned flood_full;  // port 0 at its outstanding limit

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  virtual task run();
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    env.wait_ready();
    if (variant == "reject_contend") run_contend();
    else if (variant == "reject_flood") run_flood();
    else fail($sformatf("unknown variant %s", variant));
    report_groups();
  endtask

  // PROBES
  function lgn_tb_request illegal_to(int unsigned target, int unsigned set);
    line_addr_t line = env.line_in(target, set, 0, 16384);
    return lgn_tb_request::make(4'(lgn_random::range(3, 15)), lgn_env::addr_of(line), 0, 0);
  endfunction

  function void add_probe(int unsigned port, lgn_tb_request request, string group);
    probe_t probe;
    probe.request = request;
    probe.group = group;
    probe.wait_cycles = -1;
    probe.stalls = 0;
    probe.judged = 0;
    env.port[port].send(request);
    probes.push_back(probe);
    if (!summaries.exists(group)) begin
      summary_t fresh;
      fresh.count = 0;
      fresh.over = 0;
      fresh.shortest = -1;
      fresh.longest = -1;
      fresh.total = 0;
      fresh.most_stalls = 0;
      summaries[group] = fresh;
      groups.push_back(group);
    end
  endfunction

  // Verdict of every probe: a failure as soon as its bound has passed without an answer,
  // and its wait once answered. Called once a cycle after the ports have sampled it.
  function void judge();
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      longint stalls;
      longint bound;
      if (probes[index].judged || request.accept_cycle < 0) continue;
      stalls = lgn_report::stall_cycles - request.stalls_at_accept;
      bound = ANSWER_BOUND + stalls;
      if (request.done) begin
        probes[index].judged = 1'b1;
        probes[index].wait_cycles = request.done_cycle - request.accept_cycle;
        probes[index].stalls = stalls;
        if (request.rtype != RSP_ERROR)
          fail($sformatf("%s: answered %s, expected ERROR", request.describe(), request.rtype.name()));
        if (probes[index].wait_cycles > bound)
          fail($sformatf("%s (%s) to slice %0d: ERROR %0d cycles after its handshake, bound %0d (S %0d)",
                         request.describe(), probes[index].group, request.slice(),
                         probes[index].wait_cycles, bound, stalls));
        tally(probes[index], bound);
      end else if (env.cycle - request.accept_cycle > bound + LATE_LIMIT) begin
        probes[index].judged = 1'b1;
        probes[index].stalls = stalls;
        fail($sformatf("%s (%s) to slice %0d: no answer %0d cycles after its handshake, bound %0d (S %0d)",
                       request.describe(), probes[index].group, request.slice(),
                       env.cycle - request.accept_cycle, bound, stalls));
        tally(probes[index], bound);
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
      if (probe.wait_cycles > summary.longest) summary.longest = probe.wait_cycles;
      summary.total += probe.wait_cycles;
    end
    if (probe.stalls > summary.most_stalls) summary.most_stalls = probe.stalls;
    summaries[probe.group] = summary;
  endfunction

  function bit probes_settled();
    foreach (probes[index]) if (!probes[index].judged) return 1'b0;
    return 1'b1;
  endfunction

  function void report_groups();
    foreach (groups[index]) begin
      summary_t summary = summaries[groups[index]];
      lgn_report::info($sformatf(
                       "%s: %0d ERRORs, %0d to %0d cycles (mean %0d), %0d over 64 + S, S at most %0d",
                       groups[index], summary.count, summary.shortest, summary.longest,
                       summary.count ? summary.total / summary.count : 0, summary.over,
                       summary.most_stalls));
    end
    foreach (probes[index])
      if (!probes[index].judged)
        fail($sformatf("%s (%s): never accepted", probes[index].request.describe(),
                       probes[index].group));
  endfunction

  // CONTEND
  // Ports 1 to 7 write whole lines of one slice without pause while port 0 sends three
  // reads and an illegal request to that slice, at a range of offsets from the writes' start
  task run_contend();
    line_addr_t port_lines[$];
    slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    lgn_report::info($sformatf("writes from ports 1 to 7 and probes from port 0 to slice %0d",
                               slice));

    // Resident lines
    for (int unsigned set = 0; set < 8; set++)
      port_lines.push_back(env.line_in(slice, SET_BASE + set, 0));
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++) begin
      for (int unsigned line = 0; line < WRITE_LINES; line++)
        write_lines[port].push_back(env.line_in(slice, SET_BASE + 16 * port + line, 0));
      env.port[port].hold_while_owed = 0;
    end
    foreach (port_lines[index])
      env.port[0].send(lgn_tb_request::make_read(lgn_env::addr_of(port_lines[index]), 63, 0));
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      foreach (write_lines[port][index])
        env.port[port].send(lgn_tb_request::make_read(lgn_env::addr_of(write_lines[port][index]),
                                                      63, 0));
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);

    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      int unsigned first = probes.size();
      longint start = env.cycle;
      int unsigned picks[$];
      writing = 1'b1;
      while (env.cycle - start < WARM_UP + offset) step_contend();
      for (int unsigned index = 0; index < port_lines.size(); index++) picks.push_back(index);
      for (int unsigned read = 0; read < 3; read++) begin
        int unsigned pick = lgn_random::range(0, picks.size() - 1);
        env.port[0].send(lgn_tb_request::make_read(lgn_env::addr_of(port_lines[picks[pick]]), 63,
                                                   0));
        picks.delete(pick);
      end
      add_probe(0, illegal_to(slice, SET_BASE + offset), "port 0 after three reads");
      while (!probes_settled() || env.port[0].busy()) step_contend();
      writing = 0;
      while (env.ports_busy()) step_contend();
      lgn_report::info($sformatf(
                       "offset %0d: ERROR %0d cycles after its handshake (S %0d), %0d writes sent",
                       WARM_UP + offset, probes[first].wait_cycles, probes[first].stalls,
                       writes_sent));
      if (lgn_report::finish_requested) return;
    end
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      lgn_report::info($sformatf("port %0d: %0d requests, %0d retried", port, env.port[port].sent,
                                 env.port[port].retried));
    lgn_report::info($sformatf("writers: %0d full-line writes answered ACK in %0d cycles of writing",
                               count_acks(), write_cycles));
  endtask

  task step_contend();
    if (writing) begin
      write_cycles++;
      for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++) begin
        while (env.port[port].pending.size() < 2) begin
          lgn_tb_request request = lgn_tb_request::make_write(
              lgn_env::addr_of(write_lines[port][write_next[port]]), 63, 0);
          write_next[port] = (write_next[port] + 1) % WRITE_LINES;
          env.port[port].send(request);
          writes.push_back(request);
          writes_sent++;
        end
      end
    end
    judge();
    env.wait_cycles(1);
  endtask

  function int unsigned count_acks();
    int unsigned count = 0;
    foreach (writes[index]) if (writes[index].done && writes[index].rtype == RSP_ACK) count++;
    return count;
  endfunction

  // FLOOD
  // Port 0 sends illegal requests to every slice in turn and keeps reads of resident
  // lines of every slice open, while port 3 sends an illegal request now and then
  task run_flood();
    longint start;
    longint next_side;
    int unsigned side_probes = 0;
    for (int unsigned target = 0; target < lgn_pkg::NUM_SLICES; target++)
      for (int unsigned line = 0; line < READ_LINES; line++)
        read_lines.push_back(env.line_in(target, SET_BASE + line, 0));
    foreach (read_lines[index])
      env.port[FLOOD_PORT].send(lgn_tb_request::make_read(lgn_env::addr_of(read_lines[index]), 63, 0));
    env.port[FLOOD_PORT].wait_idle();
    env.wait_memory_quiet(100);

    // Port 3 alone
    for (int unsigned index = 0; index < QUIET_PROBES; index++) begin
      add_probe(SIDE_PORT, illegal_to(lgn_random::range(0, lgn_pkg::NUM_SLICES - 1),
                                      SET_BASE + index), "port 3, port 0 quiet");
      repeat (lgn_random::range(40, 60)) step_flood();
    end
    while (!probes_settled()) step_flood();

    // Flood
    env.port[FLOOD_PORT].max_outstanding = 160;
    illegal_slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    flooding = 1'b1;
    start = env.cycle;
    flood_start = start;
    next_side = start + lgn_random::range(20, 60);
    while (env.cycle - start < FLOOD_CYCLES) begin
      if (env.cycle >= next_side) begin
        add_probe(SIDE_PORT, illegal_to(lgn_random::range(0, lgn_pkg::NUM_SLICES - 1),
                                        SET_BASE + 8 + side_probes % 32), "port 3 beside the flood");
        side_probes++;
        next_side = env.cycle + lgn_random::range(30, 60);
      end
      step_flood();
      if (lgn_report::finish_requested) return;
    end
    flooding = 0;
    while (!probes_settled() || env.ports_busy()) step_flood();
    lgn_report::info($sformatf(
                     "port 0: %0d requests taken in %0d flood cycles, %0d cycles at its outstanding limit, %0d DATA beats, %0d ERRORs",
                     flood_taken(), FLOOD_CYCLES, flood_full, env.port[FLOOD_PORT].data_beats,
                     env.port[FLOOD_PORT].errors));
  endtask

  function int unsigned flood_taken();
    int unsigned count = 0;
    foreach (probes[index]) begin
      longint accepted = probes[index].request.accept_cycle;
      if (probes[index].request.port == FLOOD_PORT && accepted >= flood_start &&
          accepted < flood_start + FLOOD_CYCLES)
        count++;
    end
    foreach (flood_reads[index]) begin
      longint accepted = flood_reads[index].accept_cycle;
      if (accepted >= flood_start && accepted < flood_start + FLOOD_CYCLES) count++;
    end
    return count;
  endfunction

  task step_flood();
    lgn_tb_request still_open[$];
    if (flooding) begin
      if (env.port[FLOOD_PORT].outstanding_count() >= env.port[FLOOD_PORT].max_outstanding)
        flood_full++;
      foreach (open_reads[index]) if (!open_reads[index].done) still_open.push_back(open_reads[index]);
      open_reads = still_open;
      while (env.port[FLOOD_PORT].pending.size() < 2) begin
        if (open_reads.size() < READ_DEPTH) begin
          lgn_tb_request request = lgn_tb_request::make_read(
              lgn_env::addr_of(read_lines[read_next]), 63, 0);
          read_next = (read_next + 1) % read_lines.size();
          env.port[FLOOD_PORT].send(request);
          open_reads.push_back(request);
          flood_reads.push_back(request);
        end else begin
          add_probe(FLOOD_PORT, illegal_to(illegal_slice, SET_BASE + 48 + probes.size() % 64),
                    "port 0 flood");
          illegal_slice = (illegal_slice + 1) % lgn_pkg::NUM_SLICES;
        end
      end
    end
    judge();
    env.wait_cycles(1);
  endtask
endclass
