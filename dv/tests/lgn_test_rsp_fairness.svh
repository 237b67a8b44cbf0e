// Response time of every response source beside a port's stream of read hits
class lgn_test_rsp_fairness extends lgn_test;
  localparam int unsigned PAIRS = 3;  // streaming ports, one after another, each into its own slice
  localparam int unsigned HOT_LINES = 32;
  localparam int unsigned STREAM_DEPTH = 12;
  localparam int unsigned STREAM_WARM_UP = 200;
  localparam int unsigned SET_BASE = 64;
  localparam longint ILLEGAL_BOUND = 64;  // RETRY and ERROR to illegal requests, plus S
  localparam int unsigned PROBES = 5;  // requests of each pair answered beside its stream

  typedef struct {
    lgn_tb_request request;
    bit tracker;  // answered within T, else within 64 + S
    string what;
    bit judged;
  } probe_t;

  string variant;
  bit one_beat;  // the stream reads one beat of a line, else the whole line
  int unsigned stream_port[PAIRS];
  int unsigned neighbour_port[PAIRS];
  int unsigned stream_slice[PAIRS];
  int unsigned stream_depth[PAIRS];
  line_addr_t hot[$];
  lgn_tb_request stream[$];
  int unsigned stream_hits;
  probe_t probes[$];

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  // A random order of 0 to count - 1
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

  // T = N (2L + 128) + S with the L that the bench memory has shown so far
  function longint tracker_bound(longint stalls_since);
    return longint'(lgn_pkg::NUM_TRK) * (2 * lgn_report::latency_bound + 128) +
        (lgn_report::stall_cycles - stalls_since);
  endfunction

  function longint bound_of(probe_t probe);
    if (probe.tracker) return tracker_bound(probe.request.stalls_at_accept);
    return ILLEGAL_BOUND + (lgn_report::stall_cycles - probe.request.stalls_at_accept);
  endfunction

  virtual task run();
    int unsigned ports[$];
    int unsigned slices[$];

    one_beat = variant == "one_beat";
    env.cycle_limit = longint'(env.sets) + PAIRS * 3000 + longint'(lgn_pkg::NUM_TRK) * (2 * 60 + 128)
        + 8000;
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 20;
      env.mem[slice].latency_max = 40;
    end
    shuffled(lgn_pkg::NUM_PORTS, ports);
    shuffled(lgn_pkg::NUM_SLICES, slices);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      stream_port[pair] = ports[pair];
      neighbour_port[pair] = ports[PAIRS+pair];
      stream_slice[pair] = slices[pair];
      stream_depth[pair] = (pair == 0) ? STREAM_DEPTH : lgn_random::range(8, 16);
    end
    env.wait_ready();
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      run_pair(pair);
      if (lgn_report::finish_requested) return;
    end
  endtask

  // One port streams read hits from one slice while the probes go to that slice
  task run_pair(int unsigned pair);
    longint probe_cycle;
    hot.delete();
    stream.delete();
    probes.delete();
    stream_hits = 0;

    // Resident lines
    for (int unsigned set = 0; set < HOT_LINES + 2; set++) begin
      line_addr_t line = env.line_in(stream_slice[pair], SET_BASE + set, 0);
      if (set < HOT_LINES) hot.push_back(line);
      env.port[stream_port[pair]].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
    end
    foreach (env.port[index]) env.port[index].wait_idle();
    env.wait_memory_quiet(100);

    // Stream and probes
    probe_cycle = env.cycle + STREAM_WARM_UP + lgn_random::range(0, 100);
    fork
      send_probes(pair, probe_cycle);
    join_none
    while (!probes_settled()) begin
      keep_stream(pair);
      judge_probes();
      env.wait_cycles(1);
    end
    judge_probes();
    lgn_report::info($sformatf(
                     "port %0d: %0d hits of slice %0d at depth %0d until every probe was answered",
                     stream_port[pair],
                     stream_hits,
                     stream_slice[pair],
                     stream_depth[pair]
                     ));
    foreach (env.port[index]) env.port[index].wait_idle();
  endtask

  // The stream keeps its depth of reads of resident lines outstanding, and a new one is
  // offered in the cycle after one completes
  function void keep_stream(int unsigned pair);
    lgn_tb_request open_requests[$];
    int unsigned open;
    foreach (stream[index]) begin
      if (!stream[index].done) open_requests.push_back(stream[index]);
      else if (stream[index].rtype == RSP_DATA) stream_hits++;
    end
    stream = open_requests;
    open = stream.size();
    while (open < stream_depth[pair]) begin
      line_addr_t line = hot[lgn_random::range(0, HOT_LINES - 1)];
      lgn_tb_request request = one_beat ?
          lgn_tb_request::make_read(lgn_env::addr_of(line, 32 * lgn_random::range(0, 1)), 31, 0) :
          lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      env.port[stream_port[pair]].send(request);
      stream.push_back(request);
      open++;
    end
  endfunction

  function void add_probe(int unsigned port, lgn_tb_request request, bit tracker, string what);
    probe_t probe;
    probe.request = request;
    probe.tracker = tracker;
    probe.what = $sformatf("%s of port %0d", what, port);
    probe.judged = 0;
    env.port[port].send(request);
    probes.push_back(probe);
  endfunction

  // The stream's port sends one request to each source of the slice's response unit, and
  // another port of the slice an illegal request behind the stream port's own
  task send_probes(int unsigned pair, longint probe_cycle);
    int unsigned slice = stream_slice[pair];
    int unsigned port = stream_port[pair];
    line_addr_t written = env.line_in(slice, SET_BASE + HOT_LINES, 0);
    line_addr_t missed = env.line_in(slice, SET_BASE + HOT_LINES + 4, 0);
    line_addr_t allocated = env.line_in(slice, SET_BASE + HOT_LINES + 5, 0);
    lgn_tb_request illegal;
    lgn_tb_request neighbour;
    while (env.cycle < probe_cycle) env.wait_cycles(1);

    illegal = lgn_tb_request::make(4'(lgn_random::range(3, 15)),
                                   lgn_env::addr_of(env.line_in(slice, SET_BASE + 200, 0)), 63, 0);
    add_probe(port, illegal, 1'b0, "ERROR to an illegal opcode");
    add_probe(port, lgn_tb_request::make_write(lgn_env::addr_of(written), 63, 0), 1'b1,
              "ACK of a full-line write hit");
    add_probe(port, lgn_tb_request::make_read(lgn_env::addr_of(missed), 63, 0), 1'b1,
              "DATA of a read miss");
    add_probe(port, lgn_tb_request::make_write(lgn_env::addr_of(allocated, 8), 15, 0), 1'b1,
              "ACK of a partial write miss");

    while (illegal.accept_cycle < 0 && !illegal.done) env.wait_cycles(1);
    env.wait_cycles(lgn_random::range(1, 4));
    neighbour = lgn_tb_request::make(4'(lgn_random::range(3, 15)),
                                     lgn_env::addr_of(env.line_in(slice, SET_BASE + 201, 0)), 0,
                                     0);
    add_probe(neighbour_port[pair], neighbour, 1'b0, "ERROR to an illegal opcode");
  endtask

  // A probe is judged once answered, or once its bound has passed without an answer
  function void judge_probes();
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      longint bound;
      longint seen;
      if (probes[index].judged || request.accept_cycle < 0) continue;
      bound = bound_of(probes[index]);
      if (request.done && !request.dropped) begin
        seen = request.done_cycle - request.accept_cycle;
        probes[index].judged = 1'b1;
        if (seen > bound)
          fail($sformatf(
               "%s to slice %0d: answered %0d cycles after its handshake, bound %0d",
               probes[index].what,
               request.slice(),
               seen,
               bound
               ));
        else
          lgn_report::info($sformatf(
                           "%s to slice %0d: answered %0d cycles after its handshake, bound %0d",
                           probes[index].what,
                           request.slice(),
                           seen,
                           bound
                           ));
      end else if (env.cycle - request.accept_cycle > bound) begin
        probes[index].judged = 1'b1;
        fail($sformatf(
             "%s to slice %0d: no answer %0d cycles after its handshake, bound %0d",
             probes[index].what,
             request.slice(),
             env.cycle - request.accept_cycle,
             bound
             ));
      end
    end
  endfunction

  // Every probe has been sent and judged. A probe that missed its bound is still waited
  // for up to T, so that its latency is reported.
  function bit probes_settled();
    if (probes.size() != PROBES) return 1'b0;
    foreach (probes[index]) begin
      lgn_tb_request request = probes[index].request;
      if (!probes[index].judged) return 1'b0;
      if (!request.done && env.cycle - request.accept_cycle <= tracker_bound(
              request.stalls_at_accept
          ))
        return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
