// Read hit bandwidth over a 20,000-cycle window, per slice
class lgn_perf_hit_bandwidth extends lgn_perf_test;
  localparam int unsigned SETS_USED = 256;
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
    real lowest = 1.0e9;
    real sum = 0.0;
    int unsigned slices_measured = 0;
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
    reads_before = memory_reads();

    // Every port keeps a few requests queued, so the block is never short of work
    window_start = env.cycle + 2000;
    window_end   = window_start + WINDOW;
    while (env.cycle < window_end) begin
      foreach (env.port[index]) begin
        while (env.port[index].pending.size() < 4) begin
          lgn_tb_request request = next_request();
          env.port[index].send(request);
          track(request);
        end
      end
      account();
      env.wait_cycles(1);
    end
    wait_all_idle();
    account();

    if (memory_reads() != reads_before) begin
      fail($sformatf("%0d memory reads during the hit measurement", memory_reads() - reads_before));
    end
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      real rate = real'(beats_in_window[slice]) / WINDOW;
      if (one_slice && slice != 0) continue;
      $display("PERF %s: slice %0d %0.3f beats per cycle (%0d requests)", name, slice, rate,
               requests_in_window[slice]);
      if (rate < lowest) lowest = rate;
      sum += rate;
      slices_measured++;
    end
    $display("PERF %s: mean %0.3f beats per cycle per slice", name, sum / slices_measured);
    report("lowest slice hit bandwidth", lowest, "beats per cycle", ">=", 0.9);
  endtask
endclass
