// Unloaded read hit latency, from the header handshake to the first DATA beat
class lgn_perf_hit_latency extends lgn_perf_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual task run();
    line_addr_t lines[lgn_pkg::NUM_SLICES];
    lgn_tb_request request;
    longint worst = 0;
    longint total = 0;
    int unsigned samples = 0;
    int unsigned reads_before;
    set_budget(3 * longint'(env.sets) + 20_000);
    env.wait_ready();

    // Resident lines, one per slice
    foreach (lines[slice]) begin
      lines[slice] = env.line_in(slice, 40 + slice, 0);
      read(slice, lines[slice], 0, request);
    end
    env.drain();
    reads_before = memory_reads();

    // Each port reads each line alone: the full line, beat 0 only and beat 1 only
    for (int unsigned port = 0; port < lgn_pkg::NUM_PORTS; port++) begin
      foreach (lines[slice]) begin
        for (int unsigned shape = 0; shape < 3; shape++) begin
          int unsigned offset = (shape == 2) ? 32 : 0;
          int unsigned len = (shape == 0) ? 63 : 31;
          longint latency;
          request = lgn_tb_request::make_read(lgn_env::addr_of(lines[slice], offset), len, 0);
          env.port[port].execute(request);
          env.wait_cycles(20);
          if (request.rtype != lgn_pkg::RSP_DATA || request.first_beat_cycle < 0) begin
            fail($sformatf("%s: no DATA response", request.describe()));
            continue;
          end
          latency = request.first_beat_cycle - request.accept_cycle;
          if (latency > worst) worst = latency;
          total += latency;
          samples++;
        end
      end
    end
    if (memory_reads() != reads_before) begin
      fail($sformatf("%0d memory reads during the hit measurement", memory_reads() - reads_before));
    end
    if (samples == 0) begin
      fail("no hit was measured");
      return;
    end

    $display("PERF %s: %0d hits, mean %0.2f cycles", name, samples, real'(total) / samples);
    report("worst hit latency", real'(worst), "cycles", "<=", 16);
  endtask
endclass
