// Full-line read hits from every port into every slice, with ERRORs and RETRYs among them
class lgn_test_rsp_reject_load extends lgn_test;
  localparam int unsigned STREAM_LINES = 16;  // per slice, one a set
  localparam int unsigned STREAM_SET_BASE = 64;
  localparam int unsigned FRESH_SET_BASE = 128;
  localparam int unsigned FRESH_SETS = 128;
  // Enough reads in flight that the slices queue DATA for every port
  localparam int unsigned STREAM_DEPTH = 32;
  localparam int unsigned BURST_MAX = 4;  // rejected requests sent back to back
  localparam int unsigned STREAM_CYCLES = 2500;
  localparam int unsigned HELD_SLICES = 2;
  // With no READ tracker in use a WRITE is admitted while fewer than 58 WRITE trackers are
  // in use, and with 58 held every later WRITE is retried however many reads run
  localparam int unsigned FILLERS = 58;

  typedef enum int unsigned {
    BAD_OPCODE,
    CROSSING,
    BAD_PART,
    EXTRA_TRANSFER,
    MISSING_TRANSFER
  } reject_kind_e;

  line_addr_t stream_lines[lgn_pkg::NUM_SLICES][$];
  int unsigned held[$];
  int unsigned fresh_count;
  longint stream_end;
  int unsigned slow_port;
  lgn_tb_request stream_sent[$];
  lgn_tb_request stream_open[lgn_pkg::NUM_PORTS][$];
  lgn_tb_request illegal_sent[$];
  lgn_tb_request probes[$];
  int unsigned kind_count[MISSING_TRANSFER+1];

  function new(string name);
    super.new(name);
  endfunction

  // A line of its own in the given slice, away from the stream sets
  function line_addr_t fresh_line(int unsigned slice);
    line_addr_t line = env.line_in(slice, FRESH_SET_BASE + fresh_count % FRESH_SETS, 0,
                                   16384 + 64 * fresh_count);
    fresh_count++;
    return line;
  endfunction

  virtual task run();
    int unsigned slices[$];
    int unsigned reads_before;
    env.cycle_limit = longint'(env.sets) + 8000;
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = 20;
      env.mem[slice].latency_max = 40;
    end
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) slices.push_back(slice);
    for (int unsigned index = 0; index < HELD_SLICES; index++) begin
      int unsigned pick = lgn_random::range(0, slices.size() - 1);
      held.push_back(slices[pick]);
      slices.delete(pick);
    end
    slow_port = lgn_random::range(0, lgn_pkg::NUM_PORTS - 1);

    env.wait_ready();
    lgn_report::info($sformatf("WRITE trackers held in slices %0d and %0d, port %0d ready 95%%",
                               held[0], held[1], slow_port));
    load_lines();
    fill();
    if (lgn_report::finish_requested) return;

    // Streams and rejected requests
    foreach (env.port[port]) env.port[port].hold_while_owed = 0;
    env.port[slow_port].response_ready_percent = 95;
    reads_before = memory_reads();
    stream_end = env.cycle + STREAM_CYCLES;
    for (int unsigned index = 0; index < lgn_pkg::NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        send_rejected(port);
      join_none
    end
    while (env.cycle < stream_end) begin
      foreach (env.port[port]) top_up(port);
      env.wait_cycles(1);
    end
    wait fork;
    if (memory_reads() != reads_before)
      fail($sformatf("%0d memory reads while the streams ran, every stream read should hit",
                     memory_reads() - reads_before));

    // The held trackers are let go, so the retried probes are granted and resent
    env.port[slow_port].response_ready_percent = 100;
    foreach (held[index]) env.mem[held[index]].hold_write_responses = 0;
    foreach (env.port[port]) env.port[port].wait_idle();
    check();
  endtask

  // LOADING
  task load_lines();
    int unsigned count = 0;
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      for (int unsigned set = 0; set < STREAM_LINES; set++) begin
        line_addr_t line = env.line_in(slice, STREAM_SET_BASE + set, 0);
        stream_lines[slice].push_back(line);
        env.port[count++ % lgn_pkg::NUM_PORTS].send(
            lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
      end
    end
    foreach (env.port[port]) env.port[port].wait_idle();
    env.wait_memory_quiet(100);
  endtask

  // Stashes without allocation behind held B take the WRITE trackers of each held slice
  task fill();
    lgn_tb_request fillers[$];
    longint start = env.cycle;
    foreach (held[index]) begin
      int unsigned port = (slow_port + 1 + index) % lgn_pkg::NUM_PORTS;
      env.mem[held[index]].hold_write_responses = 1;
      env.port[port].max_outstanding = FILLERS + 32;
      for (int unsigned count = 0; count < FILLERS; count++) begin
        lgn_tb_request request =
            lgn_tb_request::make_stash(lgn_env::addr_of(fresh_line(held[index])), 63, 0);
        env.port[port].send(request);
        fillers.push_back(request);
      end
    end
    foreach (fillers[index])
      while (fillers[index].accept_cycle < 0 && env.cycle - start < 2000) env.wait_cycles(1);
    env.wait_cycles(100);
    foreach (fillers[index]) begin
      if (fillers[index].accept_cycle < 0)
        lgn_report::fail_and_finish($sformatf("%s: filler not accepted",
                                              fillers[index].describe()));
      else if (fillers[index].retries != 0)
        fail($sformatf("%s: filler retried", fillers[index].describe()));
    end
  endtask

  // STREAMS
  // A port draws its reads from slices where it waits for no READ grant. The fillers stay
  // outstanding on their ports, so the depth counts stream reads alone.
  function void top_up(int unsigned port);
    lgn_requester requester = env.port[port];
    lgn_tb_request still_open[$];
    foreach (stream_open[port][index])
      if (!stream_open[port][index].done) still_open.push_back(stream_open[port][index]);
    stream_open[port] = still_open;
    while (requester.pending.size() < 2 && stream_open[port].size() < STREAM_DEPTH) begin
      int unsigned slice = lgn_random::range(0, lgn_pkg::NUM_SLICES - 1);
      line_addr_t line;
      lgn_tb_request request;
      for (int unsigned tries = 0; tries < lgn_pkg::NUM_SLICES; tries++) begin
        if (requester.parked[slice][0].size() == 0) break;
        slice = (slice + 1) % lgn_pkg::NUM_SLICES;
      end
      if (requester.parked[slice][0].size() != 0) return;
      line = stream_lines[slice][lgn_random::range(0, STREAM_LINES - 1)];
      request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      requester.send(request);
      stream_sent.push_back(request);
      stream_open[port].push_back(request);
    end
  endfunction

  // REJECTED REQUESTS
  // Illegal and misframed requests to any slice, and uncredited writes to a held slice
  task send_rejected(int unsigned port);
    while (1) begin
      env.wait_cycles(lgn_random::range(20, 120));
      if (env.cycle >= stream_end) break;
      if (lgn_random::percent(40)) begin
        lgn_tb_request request = lgn_tb_request::make_write(
            lgn_env::addr_of(fresh_line(held[lgn_random::range(0, HELD_SLICES - 1)])), 63, 0);
        env.port[port].send(request);
        probes.push_back(request);
      end else begin
        repeat (lgn_random::range(1, BURST_MAX)) begin
          lgn_tb_request request = rejected_request();
          env.port[port].send(request);
          illegal_sent.push_back(request);
        end
      end
    end
  endtask

  function lgn_tb_request rejected_request();
    reject_kind_e kind = reject_kind_e'(lgn_random::range(0, MISSING_TRANSFER));
    line_addr_t line = fresh_line(lgn_random::range(0, lgn_pkg::NUM_SLICES - 1));
    int unsigned offset;
    lgn_tb_request request;
    case (kind)
      BAD_OPCODE: begin
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        request.opcode = 4'(lgn_random::range(3, 15));
      end
      CROSSING: begin
        offset = lgn_random::range(1, 63);
        request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset),
                                            lgn_random::range(64 - offset, 63), 0);
      end
      BAD_PART: request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63,
                                                    lgn_random::range(16, 255));
      EXTRA_TRANSFER: begin
        if (lgn_random::percent(50)) begin
          request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
          request.transfers = lgn_random::range(2, 4);
        end else begin
          offset = lgn_random::range(0, 31);
          request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 63 - offset, 0);
          request.transfers = 3;
        end
      end
      default: begin
        offset = lgn_random::range(0, 31);
        request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset),
                                             lgn_random::range(32 - offset, 63 - offset), 0);
        request.transfers = 1;
      end
    endcase
    request.expect_error = 1'b1;
    kind_count[kind]++;
    return request;
  endfunction

  // CHECKS
  function void check();
    int unsigned judged[2] = '{0, 0};
    int unsigned beats[lgn_pkg::NUM_PORTS][lgn_pkg::NUM_SLICES];
    int unsigned hits = 0;
    string kinds = "";

    foreach (probes[index]) begin
      lgn_tb_request request = probes[index];
      if (request.retries == 0)
        fail($sformatf("%s: uncredited write to held slice %0d not retried", request.describe(),
                       request.slice()));
      else if (!request.done || request.dropped || request.rtype != RSP_ACK)
        fail($sformatf("%s: resent with a credit, answered %s", request.describe(),
                       request.rtype.name()));
    end
    foreach (illegal_sent[index])
      if (!illegal_sent[index].done || illegal_sent[index].dropped)
        fail($sformatf("%s: never answered", illegal_sent[index].describe()));

    // Every port took hits from every slice
    foreach (stream_sent[index]) begin
      lgn_tb_request request = stream_sent[index];
      if (request.done && request.rtype == RSP_DATA && request.first_beat_cycle < stream_end) begin
        int unsigned slice = request.slice();
        beats[request.port][slice] += 1;
        hits++;
      end
    end
    foreach (beats[port, slice])
      if (beats[port][slice] == 0)
        fail($sformatf("port %0d: no hit of slice %0d while the streams ran", port, slice));

    foreach (env.port[port]) begin
      judged[0] += env.port[port].answers_judged[0];
      judged[1] += env.port[port].answers_judged[1];
    end
    if (judged[0] < probes.size() || probes.size() == 0)
      fail($sformatf("%0d RETRY answers judged for %0d retried writes", judged[0], probes.size()));
    if (judged[1] < illegal_sent.size() || illegal_sent.size() == 0)
      fail($sformatf("%0d ERROR answers judged for %0d rejected requests", judged[1],
                     illegal_sent.size()));
    foreach (kind_count[index]) begin
      reject_kind_e kind = reject_kind_e'(index);
      kinds = {kinds, $sformatf(", %s %0d", kind.name(), kind_count[index])};
    end
    lgn_report::info($sformatf(
                     "%0d stream hits, %0d uncredited writes retried, %0d rejected requests (%s)",
                     hits, probes.size(), illegal_sent.size(), kinds.substr(2, kinds.len() - 1)));
  endfunction
endclass
