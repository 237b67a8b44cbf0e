// RETRY and ERROR response time while one port takes read hits from every slice
class lgn_test_rsp_reject extends lgn_test;
  localparam int unsigned ANSWER_PORT = 0;
  localparam int unsigned LOAD_PORT = 1;
  localparam int unsigned FILLER_PORT = 2;
  localparam int unsigned NEIGHBOUR_PORT = 3;
  localparam int unsigned RESIDENT = 8;  // lines of each slice
  localparam int unsigned SET_BASE = 64;
  localparam int unsigned FRESH_SET_BASE = 200;
  localparam int unsigned DEEP = 6;
  localparam int unsigned SHALLOW = 3;
  localparam int unsigned FILLERS = 58;  // every tracker the WRITE class may take
  localparam int unsigned STREAM_LEAD = 400;
  localparam int unsigned ROUND_LEAD = 150;
  localparam int unsigned NEIGHBOUR_DELAY = 4;
  localparam int unsigned PORT_PROBES = 3;
  localparam longint ANSWER_BOUND = 64;  // plus S
  localparam longint REPORT_LIMIT = 1500;  // a probe unanswered this long ends the test

  // With the WRITE share held a READ is admitted only while fewer than four READ trackers
  // are in use, so the probed slice's stream is kept at three in the RETRY variant
  localparam int unsigned HELD_DEPTH = 3;

  typedef struct {
    lgn_tb_request request;
    lgn_rsp_type_e wanted;
    string what;
    int unsigned slice;
    longint accepted;  // header handshake of the first attempt
    longint stalls_at_accept;
    bit judged;
  } probe_t;

  string variant;
  int unsigned slice;
  int unsigned order[$];
  int unsigned next_set;
  lgn_hit_stream streams[lgn_pkg::NUM_SLICES];
  probe_t probes[$];
  int unsigned probes_wanted;
  bit sending_done;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  function line_addr_t fresh_line(int unsigned target);
    return env.line_in(target, FRESH_SET_BASE + next_set++, 0, 16384);
  endfunction

  virtual task run();
    if (variant != "error" && variant != "retry" && variant != "all_slices") begin
      fail($sformatf("unknown variant %s", variant));
      return;
    end
    env.cycle_limit = longint'(env.sets) + ((variant == "all_slices") ? 6000 : 3500);
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    lgn_test_rsp_retry::shuffled(lgn_pkg::NUM_SLICES, order);
    slice = order[0];
    probes_wanted = (variant == "all_slices") ? lgn_pkg::NUM_SLICES * (PORT_PROBES + 1) :
        PORT_PROBES + 1;
    env.port[ANSWER_PORT].hold_while_owed = 0;
    env.port[NEIGHBOUR_PORT].hold_while_owed = 0;

    env.wait_ready();
    lgn_report::info($sformatf("%s probes from ports %0d and %0d, first slice %0d", variant,
                               ANSWER_PORT, NEIGHBOUR_PORT, slice));
    load_lines();
    if (variant == "retry") fill();
    if (lgn_report::finish_requested) return;

    // Streams and probes
    foreach (streams[index]) begin
      streams[index].depth = (index == slice) ? ((variant == "retry") ? HELD_DEPTH : DEEP) :
          SHALLOW;
      streams[index].running = 1'b1;
    end
    fork
      send_probes();
    join_none
    while (!sending_done || !probes_judged()) begin
      foreach (streams[index]) streams[index].top_up(env);
      check_probes();
      if (lgn_report::finish_requested) return;
      env.wait_cycles(1);
    end

    foreach (streams[index]) streams[index].running = 0;
    env.mem[slice].hold_write_responses = 0;
    foreach (env.port[port]) env.port[port].wait_idle();
    foreach (streams[index]) streams[index].top_up(env);
    check_streams();
    if (variant == "retry")
      foreach (probes[index])
        if (probes[index].request.rtype != RSP_ACK)
          fail($sformatf("%s: resent with a credit, answered %s", probes[index].request.describe(),
                         probes[index].request.rtype.name()));
  endtask

  // Eight lines of every slice made resident by another port
  task load_lines();
    foreach (streams[index]) begin
      streams[index] = new();
      streams[index].port = ANSWER_PORT;
      streams[index].slice = index;
      streams[index].one_beat = 0;
      for (int unsigned set = 0; set < RESIDENT; set++) begin
        line_addr_t line = env.line_in(index, SET_BASE + set, 0);
        streams[index].lines.push_back(line);
        env.port[LOAD_PORT].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      end
    end
    env.port[LOAD_PORT].wait_idle();
    env.wait_memory_quiet(100);
  endtask

  // The WRITE share of the slice held by stashes without allocation behind held B
  task fill();
    lgn_tb_request fillers[$];
    longint start = env.cycle;
    env.mem[slice].hold_write_responses = 1;
    env.port[FILLER_PORT].max_outstanding = 64;
    for (int unsigned index = 0; index < FILLERS; index++) begin
      lgn_tb_request request = lgn_tb_request::make_stash(lgn_env::addr_of(fresh_line(slice)), 63, 0);
      env.port[FILLER_PORT].send(request);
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

  // PROBES
  function lgn_tb_request probe_request(int unsigned target, int unsigned position,
                                        output lgn_rsp_type_e wanted, output string what);
    lgn_tb_request request;
    line_addr_t line = fresh_line(target);
    wanted = RSP_ERROR;
    if (variant == "retry") begin
      wanted = RSP_RETRY;
      what = "RETRY of a one-beat WRITE";
      return lgn_tb_request::make_write(lgn_env::addr_of(line), 31, 0);
    end
    if (variant == "error") begin
      request = lgn_tb_request::make((position < PORT_PROBES) ? 4'd5 : 4'd6, lgn_env::addr_of(line),
                                     63, 0);
      what = $sformatf("ERROR to opcode %0d", request.opcode);
      return request;
    end
    case (position)
      0: begin
        request = lgn_tb_request::make(4'(lgn_random::range(3, 15)), lgn_env::addr_of(line), 63, 0);
        what = $sformatf("ERROR to opcode %0d", request.opcode);
      end
      1: begin
        // A full-line write sent as one transfer, so the request ends at its header
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        request.transfers = 1;
        request.expect_error = 1'b1;
        what = "ERROR to a write with too few transfers";
      end
      2: begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, lgn_random::range(16, 255));
        what = $sformatf("ERROR to partition %0d", request.part);
      end
      default: begin
        int unsigned offset = lgn_random::range(33, 63);
        request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset),
                                            lgn_random::range(64 - offset, 63), 0);
        what = "ERROR to a range across the line";
      end
    endcase
    return request;
  endfunction

  function lgn_tb_request add_probe(int unsigned port, int unsigned target, int unsigned position);
    probe_t probe;
    probe.request = probe_request(target, position, probe.wanted, probe.what);
    probe.what = $sformatf("%s from port %0d", probe.what, port);
    probe.slice = target;
    probe.accepted = -1;
    probe.judged = 0;
    env.port[port].send(probe.request);
    probes.push_back(probe);
    return probe.request;
  endfunction

  // Three probes from the answering port, then one from the neighbour a few cycles after
  // the handshake of the third
  task probe_slice(int unsigned target);
    lgn_tb_request third;
    for (int unsigned position = 0; position < PORT_PROBES; position++)
      third = add_probe(ANSWER_PORT, target, position);
    while (third.accept_cycle < 0 && third.retries == 0 && !third.done) env.wait_cycles(1);
    env.wait_cycles(NEIGHBOUR_DELAY);
    void'(add_probe(NEIGHBOUR_PORT, target, PORT_PROBES));
  endtask

  task send_probes();
    if (variant != "all_slices") begin
      env.wait_cycles(STREAM_LEAD);
      probe_slice(slice);
    end else begin
      env.wait_cycles(STREAM_LEAD - ROUND_LEAD);
      foreach (order[round]) begin
        foreach (streams[index]) streams[index].depth = (index == order[round]) ? DEEP : SHALLOW;
        env.wait_cycles(ROUND_LEAD);
        probe_slice(order[round]);
        while (!probes_judged()) env.wait_cycles(1);
      end
    end
    sending_done = 1'b1;
  endtask

  // Called once a cycle after the ports have sampled it, so a probe is judged in the
  // cycle of its answer and S counts the cycles from its handshake to its answer
  function void check_probes();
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
        string figures = $sformatf(
            "%s to slice %0d: answered %0d cycles after its handshake, bound %0d (S %0d)",
            probes[index].what, probes[index].slice, answer - probes[index].accepted, bound,
            stalls);
        probes[index].judged = 1'b1;
        if (seen != probes[index].wanted)
          fail($sformatf("%s: %s, expected %s", request.describe(), seen.name(),
                         probes[index].wanted.name()));
        if (answer - probes[index].accepted > bound) fail(figures);
        else lgn_report::info(figures);
      end else if (env.cycle - probes[index].accepted > REPORT_LIMIT) begin
        probes[index].judged = 1'b1;
        lgn_report::fail_and_finish($sformatf(
                                    "%s to slice %0d: no answer %0d cycles after its handshake, bound %0d (S %0d)",
                                    probes[index].what, probes[index].slice,
                                    env.cycle - probes[index].accepted, bound, stalls));
      end
    end
  endfunction

  function bit probes_judged();
    foreach (probes[index]) if (!probes[index].judged) return 1'b0;
    return 1'b1;
  endfunction

  // No stream read was retried, and every slice kept delivering hits to the port
  function void check_streams();
    foreach (streams[index]) begin
      lgn_report::info($sformatf("port %0d: %0d hits of slice %0d", ANSWER_PORT,
                                 streams[index].hits, index));
      if (streams[index].retried() != 0)
        fail($sformatf("port %0d: %0d stream reads of slice %0d retried", ANSWER_PORT,
                       streams[index].retried(), index));
      if (streams[index].hits == 0)
        fail($sformatf("port %0d: no hit of slice %0d while the probes were answered",
                       ANSWER_PORT, index));
    end
    if (probes.size() != probes_wanted)
      fail($sformatf("%0d probes sent, %0d planned", probes.size(), probes_wanted));
  endfunction
endclass
