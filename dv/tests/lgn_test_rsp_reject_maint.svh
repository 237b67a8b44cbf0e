// ERROR time and clean-all progress while seven ports keep one slice busy. Checked: every
// ERROR to port 0 within 64 + S of its handshake while the load lasts, the clean done within
// 16 x its time alone, every line dirty at its start written back, and the write-back rate
// of the walk during the load at least a 16th of its rate alone.
class lgn_test_rsp_reject_maint extends lgn_test;
  localparam longint ANSWER_BOUND = 64;  // plus S
  localparam longint LATE_LIMIT = 2000;  // a late answer is still waited for, to report its time
  localparam int unsigned PROBE_PORT = 0;
  localparam int unsigned SET_BASE = 0;  // the walk meets the dirty lines first
  localparam int unsigned DIRTY_SETS = 64;  // every way of each, so 1024 dirty lines
  localparam int unsigned STREAM_LINES = 16;  // per streaming port
  localparam int unsigned WARM_UP = 200;
  localparam int unsigned PROBE_GAP_MIN = 35;
  localparam int unsigned PROBE_GAP_MAX = 45;
  localparam int unsigned PROBE_KINDS = 4;
  localparam longint LOAD_WINDOW = 8_000;  // about 200 probes
  localparam longint RATE_SPAN = 1000;
  localparam int unsigned STEPS_IN_FLIGHT = 4;

  // The walk gets at least one tag pipeline slot in every 16 cycles in which the pipeline
  // can issue, however many requests wait, so each slot that the command takes alone
  // can cost at most 16 cycles under load. The load is held only for LOAD_WINDOW cycles
  // of the clean, so the bound on the whole clean is loose, and the write-back rate while
  // the load lasts is held to the same share of the rate alone.
  localparam longint SLOT_SHARE = 16;

  typedef struct {
    lgn_tb_request request;
    string what;
    longint wait_cycles;
    longint stalls;
    bit judged;
  } probe_t;

  string variant;
  int unsigned slice;
  line_addr_t dirty_lines[$];
  line_addr_t stream_lines[lgn_pkg::NUM_PORTS][$];
  lgn_tb_request last_sent[lgn_pkg::NUM_PORTS][$];  // per stream line, the last request on it
  int unsigned stream_next[lgn_pkg::NUM_PORTS];
  lgn_tb_request stream_sent[$];
  bit streaming;
  bit probing;
  int unsigned probe_count;
  probe_t probes[$];
  longint writeback_cycles[$];  // AW of every write burst of the slice
  longint load_end;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  virtual task run();
    longint alone;
    longint loaded;
    longint budget;
    longint start;
    int unsigned writes_before[line_addr_t];
    bit done;
    longint alone_span;
    real alone_rate;

    if (variant != "write" && variant != "read") begin
      fail($sformatf("unknown variant %s", variant));
      return;
    end
    foreach (env.mem[index]) begin
      env.mem[index].latency_min = 20;
      env.mem[index].latency_max = 40;
    end
    slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
    env.cycle_limit = 60_000;
    env.wait_ready();
    lgn_report::info($sformatf("%s streams from ports 1 to 7 and ERROR probes from port %0d to slice %0d",
                               variant, PROBE_PORT, slice));

    // Dirty lines
    for (int unsigned set = 0; set < DIRTY_SETS; set++)
      for (int unsigned k = 0; k < lgn_pkg::NUM_WAYS; k++)
        dirty_lines.push_back(env.line_in(slice, SET_BASE + set, k));
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      for (int unsigned index = 0; index < STREAM_LINES; index++) begin
        stream_lines[port].push_back(dirty_lines[(port - 1) + (lgn_pkg::NUM_PORTS - 1) * index]);
        last_sent[port].push_back(null);
      end
    dirty_all();
    fork
      watch_writebacks();
    join_none

    // Clean alone
    start = env.cycle;
    clean_all(0, done);
    if (!done) return;
    alone = env.regs.maint_done_cycle - start;
    if (env.model.compare_memory() != 0) fail("memory differs from the model after the clean alone");
    budget = SLOT_SHARE * alone;
    alone_span = writeback_span(start, env.cycle);
    alone_rate = rate(writebacks(start, env.cycle), alone_span);
    lgn_report::info($sformatf(
                     "clean of every line alone took %0d cycles, budget under load %0d, %0d write-backs in %0d cycles, %0.1f per %0d cycles",
                     alone, budget, writebacks(start, env.cycle), alone_span, alone_rate,
                     RATE_SPAN));

    // Clean under load
    dirty_all();
    env.cycle_limit = env.cycle + budget + 5 * alone + 30_000;
    foreach (dirty_lines[index])
      writes_before[dirty_lines[index]] = env.mem[slice].writes_of(dirty_lines[index]);
    for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
      env.port[port].hold_while_owed = 0;
    streaming = 1'b1;
    fork
      forever step();
    join_none
    env.wait_cycles(WARM_UP);
    probing = 1'b1;
    fork
      send_probes();
    join_none
    start = env.cycle;
    fork
      begin
        env.wait_cycles(LOAD_WINDOW);
        stop_load();
      end
    join_none
    clean_all(budget, done);
    stop_load();
    loaded = env.cycle - start;
    if (done) loaded = env.regs.maint_done_cycle - start;
    if (done)
      lgn_report::info($sformatf(
                       "clean of every line with %s load for its first %0d cycles took %0d cycles, alone %0d, budget %0d",
                       variant, load_end - start, loaded, alone, budget));
    else
      fail($sformatf("clean of every line under %s load not done within %0d cycles (16 x %0d alone)",
                     variant, budget, alone));
    check_progress(start, alone_rate);
    foreach (dirty_lines[index])
      if (env.mem[slice].writes_of(dirty_lines[index]) <= writes_before[dirty_lines[index]] && done)
        fail($sformatf("line %h was dirty when the clean was accepted and not written back",
                       dirty_lines[index]));

    // Without load the command must still end
    if (!done) begin
      start = env.cycle;
      while (env.ports_busy()) env.wait_cycles(1);
      clean_wait(4 * alone, done);
      if (done) lgn_report::info($sformatf("clean done %0d cycles after the load ended",
                                           env.cycle - start));
      else fail($sformatf("clean still not done %0d cycles after the load ended", env.cycle - start));
    end
    while (env.ports_busy() || !probes_settled()) env.wait_cycles(1);
    report();
  endtask

  // Every dirty line written whole, spread over the ports
  task dirty_all();
    foreach (dirty_lines[index])
      env.port[index % lgn_pkg::NUM_PORTS].send(
          lgn_tb_request::make_write(lgn_env::addr_of(dirty_lines[index]), 63, 0));
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
  endtask

  // MAINTENANCE
  task clean_all(longint limit, output bit done);
    bit slverr;
    env.regs.start_maintenance(lgn_pkg::MT_OP_CLEAN, lgn_pkg::MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) begin
      fail("clean of every line refused");
      done = 0;
      return;
    end
    clean_wait(limit, done);
  endtask

  // A limit of zero waits as long as the cycle limit allows
  task clean_wait(longint limit, output bit done);
    logic [31:0] status;
    longint start = env.cycle;
    done = 0;
    while (limit == 0 || env.cycle - start <= limit) begin
      env.regs.read_checked(lgn_pkg::REG_MAINT_STATUS, status);
      lgn_report::maint_polls++;
      if (!status[0] && status[1]) begin
        env.regs.maint_done_cycle = env.cycle;
        done = 1'b1;
        return;
      end
    end
  endtask

  // PROGRESS
  task watch_writebacks();
    int unsigned seen = env.mem[slice].writes;
    forever begin
      env.wait_cycles(1);
      while (seen < env.mem[slice].writes) begin
        writeback_cycles.push_back(env.cycle);
        seen++;
      end
    end
  endtask

  function int unsigned writebacks(longint from, longint to);
    int unsigned count = 0;
    foreach (writeback_cycles[index])
      if (writeback_cycles[index] >= from && writeback_cycles[index] < to) count++;
    return count;
  endfunction

  // Ends at the last write-back once every dirty line has left, otherwise at the end given
  function longint writeback_span(longint from, longint to);
    longint last = from;
    if (writebacks(from, to) < dirty_lines.size()) return to - from;
    foreach (writeback_cycles[index])
      if (writeback_cycles[index] >= from && writeback_cycles[index] < to)
        last = writeback_cycles[index] + 1;
    return last - from;
  endfunction

  function real rate(int unsigned count, longint span);
    return span > 0 ? real'(count) * RATE_SPAN / span : 0.0;
  endfunction

  function void stop_load();
    if (!streaming) return;
    load_end = env.cycle;
    streaming = 0;
    probing = 0;
  endfunction

  // The write-backs of up to STEPS_IN_FLIGHT steps may not have left when the load ends
  function void check_progress(longint start, real alone_rate);
    longint span = writeback_span(start, load_end);
    int unsigned count = writebacks(start, load_end);
    real required = alone_rate * span / (SLOT_SHARE * RATE_SPAN) - STEPS_IN_FLIGHT;
    int unsigned fewest = count;
    int unsigned empty = 0;
    for (longint from = start; from + RATE_SPAN <= start + span; from += RATE_SPAN) begin
      int unsigned in_span = writebacks(from, from + RATE_SPAN);
      if (in_span < fewest) fewest = in_span;
      if (in_span == 0) empty++;
    end
    lgn_report::info($sformatf(
                     "under %s load: %0d write-backs in %0d cycles, %0.1f per %0d cycles, alone %0.1f, fewest in %0d cycles %0d, spans without one %0d",
                     variant, count, span, rate(count, span), RATE_SPAN, alone_rate, RATE_SPAN,
                     fewest, empty));
    if (real'(count) < required)
      fail($sformatf("%0d write-backs in %0d cycles under load, at least %0.1f expected (%0.1f per %0d cycles alone, one slot in %0d)",
                     count, span, required, alone_rate, RATE_SPAN, SLOT_SHARE));
  endfunction

  // STREAMS
  task step();
    if (streaming)
      for (int unsigned port = 1; port < lgn_pkg::NUM_PORTS; port++)
        while (env.port[port].pending.size() < 2 && top_up(port)) ;
    judge();
    env.wait_cycles(1);
  endtask

  // The next line of the port gets a request once its last one is answered, so that no
  // two of one port's requests to a line are in flight
  function bit top_up(int unsigned port);
    int unsigned index = stream_next[port];
    line_addr_t line = stream_lines[port][index];
    lgn_tb_request request;
    if (last_sent[port][index] != null && !last_sent[port][index].done) return 0;
    if (variant == "write") request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
    else request = lgn_tb_request::make_read(lgn_env::addr_of(line, 32 * lgn_random::range(0, 1)),
                                             31, 0);
    env.port[port].send(request);
    last_sent[port][index] = request;
    stream_sent.push_back(request);
    stream_next[port] = (index + 1) % STREAM_LINES;
    return 1'b1;
  endfunction

  // PROBES
  function lgn_tb_request illegal_request(output string what);
    line_addr_t line = env.line_in(slice, SET_BASE + DIRTY_SETS + probe_count % 64, 0, 16384);
    lgn_tb_request request;
    int unsigned offset;
    case (probe_count++ % PROBE_KINDS)
      0: begin
        request = lgn_tb_request::make(4'(lgn_random::range(3, 15)), lgn_env::addr_of(line), 63, 0);
        what = $sformatf("opcode %0d", request.opcode);
      end
      1: begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, lgn_random::range(16, 255));
        what = $sformatf("partition %0d", request.part);
      end
      2: begin
        offset = lgn_random::range(33, 63);
        request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset),
                                            lgn_random::range(64 - offset, 63), 0);
        what = "range across the line";
      end
      default: begin
        // A full-line write sent as one transfer, so the request ends at its header
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        request.transfers = 1;
        what = "write with too few transfers";
      end
    endcase
    request.expect_error = 1'b1;
    return request;
  endfunction

  task send_probes();
    while (probing) begin
      probe_t probe;
      probe.request = illegal_request(probe.what);
      probe.wait_cycles = -1;
      probe.stalls = 0;
      probe.judged = 0;
      env.port[PROBE_PORT].send(probe.request);
      probes.push_back(probe);
      env.wait_cycles(lgn_random::range(PROBE_GAP_MIN, PROBE_GAP_MAX));
    end
  endtask

  // Called once a cycle after the ports have sampled it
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
          fail($sformatf("%s: answered %s, expected ERROR", request.describe(),
                         request.rtype.name()));
        if (probes[index].wait_cycles > bound)
          fail($sformatf("%s (%s): ERROR %0d cycles after its handshake, bound %0d (S %0d)",
                         request.describe(), probes[index].what, probes[index].wait_cycles, bound,
                         stalls));
      end else if (env.cycle - request.accept_cycle > bound + LATE_LIMIT) begin
        probes[index].judged = 1'b1;
        probes[index].stalls = stalls;
        fail($sformatf("%s (%s): no answer %0d cycles after its handshake, bound %0d (S %0d)",
                       request.describe(), probes[index].what, env.cycle - request.accept_cycle,
                       bound, stalls));
      end
    end
  endfunction

  function bit probes_settled();
    foreach (probes[index]) if (!probes[index].judged) return 1'b0;
    return 1'b1;
  endfunction

  // RESULTS
  function void report();
    int unsigned answered = 0;
    int unsigned over = 0;
    int unsigned worst = 0;
    longint total = 0;
    int unsigned acked = 0;
    int unsigned retried = 0;
    foreach (probes[index]) begin
      if (probes[index].wait_cycles < 0) continue;
      answered++;
      total += probes[index].wait_cycles;
      if (probes[index].wait_cycles > ANSWER_BOUND + probes[index].stalls) over++;
      if (probes[index].wait_cycles > probes[worst].wait_cycles || probes[worst].wait_cycles < 0)
        worst = index;
    end
    if (answered == 0) begin
      fail("no probe answered");
      return;
    end
    lgn_report::info($sformatf(
                     "%0d ERRORs, mean %0d cycles, %0d over 64 + S, worst %0d cycles with S %0d (%s)",
                     answered, total / answered, over, probes[worst].wait_cycles,
                     probes[worst].stalls, probes[worst].what));
    foreach (stream_sent[index]) begin
      if (stream_sent[index].retries != 0) retried++;
      if (stream_sent[index].done && !stream_sent[index].dropped &&
          stream_sent[index].rtype == (variant == "write" ? RSP_ACK : RSP_DATA))
        acked++;
    end
    lgn_report::info($sformatf("streams: %0d requests, %0d completed, %0d retried at least once",
                               stream_sent.size(), acked, retried));
    if (acked == 0) fail("no stream request completed during the clean");
  endfunction
endclass
