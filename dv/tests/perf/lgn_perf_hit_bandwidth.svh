// Read hit bandwidth over a 20,000-cycle window, per slice
class lgn_perf_hit_bandwidth extends lgn_perf_test;
  localparam int unsigned SETS_USED = 256;
  localparam int unsigned WARM_UP = 200;  // queues fill within a few hit latencies
  bit one_slice;  // one-beat reads into slice 0, else full-line reads over every slice
  line_addr_t footprint[$];

  function new(string name, bit one_slice);
    super.new(name);
    this.one_slice = one_slice;
  endfunction

  function lgn_tb_request next_request();
    line_addr_t line = footprint[lgn_random::range(0, footprint.size()-1)];
    if (one_slice) begin
      return lgn_tb_request::make_read(lgn_env::addr_of(line, 32 * lgn_random::range(0, 1)), 31, 0);
    end
    return lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
  endfunction

  virtual task run();
    int unsigned reads_before;
    int unsigned retries_before;
    int unsigned beats_at_start[lgn_pkg::NUM_SLICES];
    int unsigned beats_at_end[lgn_pkg::NUM_SLICES];
    longint window_start;
    real lowest = 1.0e9;
    real sum = 0.0;
    int unsigned slices_measured = 0;
    set_budget(longint'(env.sets) + 3 * WINDOW);
    env.wait_ready();

    // Footprint, one line per set, loaded by misses
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      if (one_slice && slice != 0) continue;
      for (int unsigned set = 0; set < SETS_USED; set++)
      footprint.push_back(env.line_in(slice, set, 0));
    end
    foreach (footprint[index]) begin
      env.port[index%lgn_pkg::NUM_PORTS].send(lgn_tb_request::make_read(
                                              lgn_env::addr_of(footprint[index]), 63, 0));
    end
    wait_all_idle();
    reads_before   = memory_reads();
    retries_before = retries();

    // Enough requests in flight to cover the hit latency at one beat per cycle, and few
    // enough that a slice never runs out of READ trackers
    foreach (env.port[index]) env.port[index].max_outstanding = one_slice ? 7 : 32;

    // Every port keeps requests queued, so the block is never short of work
    window_start = env.cycle + WARM_UP;
    while (env.cycle < window_start + WINDOW) begin
      if (env.cycle == window_start) beats_by_slice(beats_at_start);
      foreach (env.port[index]) begin
        while (env.port[index].pending.size() < 4) env.port[index].send(next_request());
      end
      env.wait_cycles(1);
    end
    beats_by_slice(beats_at_end);
    wait_all_idle();

    if (memory_reads() != reads_before) begin
      fail($sformatf("%0d memory reads during the hit measurement", memory_reads() - reads_before));
    end
    $display("PERF %s: %0d retries during the measurement", name, retries() - retries_before);
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      real rate = real'(beats_at_end[slice] - beats_at_start[slice]) / WINDOW;
      if (one_slice && slice != 0) continue;
      $display("PERF %s: slice %0d %0.3f beats per cycle over %0d cycles", name, slice, rate,
               WINDOW);
      if (rate < lowest) lowest = rate;
      sum += rate;
      slices_measured++;
    end
    $display("PERF %s: mean %0.3f beats per cycle per slice", name, sum / slices_measured);
    report("lowest slice hit bandwidth", lowest, "beats per cycle", ">=", 0.9);
  endtask
endclass
