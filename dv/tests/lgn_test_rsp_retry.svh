// Read hits of resident lines kept outstanding from one port and slice
class lgn_hit_stream;
  int unsigned port;
  int unsigned slice;
  int unsigned depth;
  bit one_beat;
  logic [lgn_pkg::LINE_ADDR_W-1:0] lines[$];
  lgn_tb_request open[$];
  lgn_tb_request sent[$];
  int unsigned hits;
  bit running;

  // A new read is offered in the cycle after one completes
  function void top_up(lgn_env env);
    lgn_tb_request still_open[$];
    foreach (open[index]) begin
      if (!open[index].done) still_open.push_back(open[index]);
      else if (open[index].rtype == lgn_pkg::RSP_DATA) hits++;
    end
    open = still_open;
    while (running && open.size() < depth) begin
      logic [lgn_pkg::LINE_ADDR_W-1:0] line = lines[lgn_random::range(0, lines.size() - 1)];
      lgn_tb_request request = one_beat ?
          lgn_tb_request::make_read(lgn_env::addr_of(line, 32 * lgn_random::range(0, 1)), 31, 0) :
          lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[port].send(request);
      open.push_back(request);
      sent.push_back(request);
    end
  endfunction

  function int unsigned retried();
    int unsigned count = 0;
    foreach (sent[index]) if (sent[index].retries != 0) count++;
    return count;
  endfunction
endclass

// RETRY and ERROR response time beside read-hit streams
class lgn_test_rsp_retry extends lgn_test;
  localparam int unsigned FILLERS = 58;  // every tracker the retried class may take, held
  localparam int unsigned HOT_LINES = 24;
  localparam int unsigned SET_BASE = 64;
  localparam longint ANSWER_BOUND = 64;  // plus S
  localparam int unsigned ROUNDS = 3;  // one ERROR and one RETRY probe each
  localparam int unsigned CROSS_STREAMS = 4;  // the probe port and three more
  // The same-slice stream must stay below the READ class reserve of four trackers, because a
  // WRITE is retried for want of a tracker only while READ holds fewer than four
  localparam int unsigned SAME_DEPTH = 2;

  typedef struct {
    lgn_tb_request request;
    lgn_rsp_type_e wanted;
    string what;
    longint accepted;  // handshake of the probed attempt
    longint stalls;  // S since the handshake
    bit judged;
  } probe_t;

  string variant;
  int unsigned slice;
  int unsigned probe_port;
  int unsigned filler_port;
  int unsigned retry_class;
  int unsigned next_set;
  lgn_hit_stream streams[$];
  probe_t probes[$];
  int unsigned probes_wanted;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  static function void shuffled(int unsigned count, output int unsigned values[$]);
    values.delete();
    for (int unsigned index = 0; index < count; index++) values.push_back(index);
    for (int index = int'(count) - 1; index > 0; index--) begin
      int unsigned other = lgn_random::range(0, index);
      int unsigned value = values[index];
      values[index] = values[other];
      values[other] = value;
    end
  endfunction

  function line_addr_t fresh_line();
    return env.line_in(slice, next_set++, 0, 16384);
  endfunction

  virtual task run();
    int unsigned ports[$];
    int unsigned slices[$];
    int unsigned ready_choices[3] = '{100, 90, 75};
    env.cycle_limit = longint'(env.sets) + 15_000;
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    shuffled(lgn_pkg::NUM_PORTS, ports);
    shuffled(lgn_pkg::NUM_SLICES, slices);
    slice = slices[0];
    probe_port = ports[0];
    next_set = SET_BASE + HOT_LINES;

    if (variant == "cross_slice") begin
      retry_class = lgn_random::range(0, 1);
      filler_port = ports[CROSS_STREAMS];
      for (int unsigned index = 0; index < CROSS_STREAMS; index++)
        add_stream(ports[index], slices[1+index], lgn_random::range(8, 16),
                   ready_choices[lgn_random::range(0, 2)]);
    end else if (variant == "same_slice") begin
      retry_class = 1;
      filler_port = ports[1];
      add_stream(probe_port, slice, SAME_DEPTH, ready_choices[lgn_random::range(0, 1)]);
    end else begin
      fail($sformatf("unknown variant %s", variant));
      return;
    end
    env.port[probe_port].hold_while_owed = 0;

    env.wait_ready();
    lgn_report::info($sformatf(
                     "probes from port %0d to slice %0d, %s retried, fillers from port %0d",
                     probe_port, slice, retry_class ? "WRITE" : "READ", filler_port));
    load_lines();
    fill();
    if (lgn_report::finish_requested) return;

    foreach (streams[index]) streams[index].running = 1'b1;
    probes_wanted = 2 * ROUNDS;
    fork
      send_probes();
    join_none
    while (!probes_settled()) begin
      foreach (streams[index]) streams[index].top_up(env);
      count_cycle();
      env.wait_cycles(1);
    end
    count_cycle();
    foreach (streams[index]) begin
      streams[index].running = 0;
      lgn_report::info($sformatf(
                       "port %0d: %0d hits of slice %0d at depth %0d%s, ready %0d%%",
                       streams[index].port, streams[index].hits, streams[index].slice,
                       streams[index].depth, streams[index].one_beat ? ", one beat" : "",
                       env.port[streams[index].port].response_ready_percent));
    end

    // The streams end and the held trackers are let go, so the retried probes are granted
    foreach (env.port[port]) env.port[port].response_ready_percent = 100;
    env.mem[slice].hold_reads = 0;
    env.mem[slice].hold_write_responses = 0;
    foreach (env.port[port]) env.port[port].wait_idle();
    foreach (streams[index]) streams[index].top_up(env);
    check_streams();
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      if (probes[index].wanted == RSP_RETRY && request.rtype != (retry_class ? RSP_ACK : RSP_DATA))
        fail($sformatf("%s: resent with a credit, answered %s", request.describe(),
                       request.rtype.name()));
    end
  endtask

  function void add_stream(int unsigned port, int unsigned stream_slice, int unsigned depth,
                           int unsigned ready);
    lgn_hit_stream stream = new();
    stream.port = port;
    stream.slice = stream_slice;
    stream.depth = depth;
    stream.one_beat = lgn_random::range(0, 1);
    for (int unsigned set = 0; set < HOT_LINES; set++)
      stream.lines.push_back(env.line_in(stream_slice, SET_BASE + set, 0));
    env.port[port].response_ready_percent = ready;
    streams.push_back(stream);
  endfunction

  // Every stream line made resident before the fill
  task load_lines();
    foreach (streams[index])
      foreach (streams[index].lines[position])
        env.port[streams[index].port].send(lgn_tb_request::make_read(
                                           lgn_env::addr_of(streams[index].lines[position]), 63, 0));
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
  endtask

  // The retried class's share of the slice is held: reads behind held fills, or stashes
  // without allocation behind held B
  task fill();
    lgn_tb_request fillers[$];
    longint start = env.cycle;
    if (retry_class == 0) env.mem[slice].hold_reads = 1;
    else env.mem[slice].hold_write_responses = 1;
    env.port[filler_port].max_outstanding = 64;
    for (int unsigned index = 0; index < FILLERS; index++) begin
      lgn_tb_request request = (retry_class == 0) ?
          lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0) :
          lgn_tb_request::make_stash(lgn_env::addr_of(fresh_line()), 63, 0);
      env.port[filler_port].send(request);
      fillers.push_back(request);
    end
    foreach (fillers[index])
      while (fillers[index].accept_cycle < 0 && env.cycle - start < 2000) env.wait_cycles(1);
    env.wait_cycles(100);
    foreach (fillers[index]) begin
      if (fillers[index].accept_cycle < 0)
        lgn_report::fail_and_finish($sformatf("%s: filler not accepted", fillers[index].describe()));
      else if (fillers[index].retries != 0)
        fail($sformatf("%s: filler retried", fillers[index].describe()));
    end
  endtask

  function lgn_tb_request illegal_request();
    line_addr_t line = fresh_line();
    case (lgn_random::range(0, 2))
      0:
      return lgn_tb_request::make(4'(lgn_random::range(3, 15)), lgn_env::addr_of(line), 0, 0);
      1: begin
        int unsigned offset = lgn_random::range(33, 63);
        return lgn_tb_request::make_read(lgn_env::addr_of(line, offset),
                                         lgn_random::range(64 - offset, 63), 0);
      end
      default: return lgn_tb_request::make_read(lgn_env::addr_of(line), 63,
                                                lgn_random::range(16, 255));
    endcase
  endfunction

  function void add_probe(lgn_tb_request request, lgn_rsp_type_e wanted, string what);
    probe_t probe;
    probe.request = request;
    probe.wanted = wanted;
    probe.what = what;
    probe.accepted = -1;
    probe.stalls = 0;
    probe.judged = 0;
    env.port[probe_port].send(request);
    probes.push_back(probe);
  endfunction

  task send_probes();
    for (int unsigned round_index = 0; round_index < ROUNDS; round_index++) begin
      bit error_first = lgn_random::range(0, 1);
      lgn_tb_request retried = (retry_class == 0) ?
          lgn_tb_request::make_read(lgn_env::addr_of(fresh_line()), 63, 0) :
          lgn_tb_request::make_write(lgn_env::addr_of(fresh_line()), 63, 0);
      env.wait_cycles(lgn_random::range(150, 300));
      if (error_first) add_probe(illegal_request(), RSP_ERROR, "ERROR to an illegal request");
      env.wait_cycles(lgn_random::range(0, 3));
      add_probe(retried, RSP_RETRY, retry_class ? "RETRY of a WRITE" : "RETRY of a READ");
      env.wait_cycles(lgn_random::range(0, 3));
      if (!error_first) add_probe(illegal_request(), RSP_ERROR, "ERROR to an illegal request");
    end
  endtask

  // S of every open probe, from the cycle of its handshake to that of its answer, then
  // the verdict. Called once a cycle after the ports have sampled it.
  function void count_cycle();
    bit stalled = 0;
    foreach (env.port[port]) if (env.port[port].stalled) stalled = 1'b1;
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      longint answer = -1;
      longint bound;
      if (probes[index].judged) continue;
      if (probes[index].accepted < 0) begin
        if (request.accept_cycle < 0) continue;
        probes[index].accepted = request.accept_cycle;
      end
      probes[index].stalls += stalled;
      bound = ANSWER_BOUND + probes[index].stalls;

      if (request.retries != 0) answer = request.retry_cycle;
      else if (request.done) answer = request.done_cycle;
      if (answer >= 0) begin
        lgn_rsp_type_e seen = (request.retries != 0) ? RSP_RETRY : request.rtype;
        probes[index].judged = 1'b1;
        if (seen != probes[index].wanted)
          fail($sformatf("%s: %s, expected %s", request.describe(), seen.name(),
                         probes[index].wanted.name()));
        if (answer - probes[index].accepted > bound)
          fail($sformatf(
               "%s to slice %0d: answered %0d cycles after its handshake, bound %0d (S %0d)",
               probes[index].what, slice, answer - probes[index].accepted, bound,
               probes[index].stalls));
        else
          lgn_report::info($sformatf(
                           "%s to slice %0d: answered %0d cycles after its handshake, bound %0d (S %0d)",
                           probes[index].what, slice, answer - probes[index].accepted, bound,
                           probes[index].stalls));
      end else if (env.cycle - probes[index].accepted > bound) begin
        probes[index].judged = 1'b1;
        fail($sformatf(
             "%s to slice %0d: no answer %0d cycles after its handshake, bound %0d (S %0d)",
             probes[index].what, slice, env.cycle - probes[index].accepted, bound,
             probes[index].stalls));
      end
    end
  endfunction

  function bit probes_settled();
    if (probes.size() != probes_wanted) return 1'b0;
    foreach (probes[index]) if (!probes[index].judged) return 1'b0;
    return 1'b1;
  endfunction

  // No stream read was retried, and every stream kept delivering hits
  function void check_streams();
    foreach (streams[index]) begin
      if (streams[index].retried() != 0)
        fail($sformatf("port %0d: %0d stream reads of slice %0d retried", streams[index].port,
                       streams[index].retried(), streams[index].slice));
      if (streams[index].hits == 0)
        fail($sformatf("port %0d: no hit of slice %0d while the probes were answered",
                       streams[index].port, streams[index].slice));
    end
  endfunction
endclass
