// Read hit bandwidth over a 20,000-cycle window, per slice
class lgn_perf_hit_bandwidth extends lgn_perf_test;
  localparam int unsigned SETS_USED = 256;
  localparam int unsigned WARM_UP = 200;  // queues fill within a few hit latencies
  localparam int unsigned CHURN_SETS = 16;  // sets of the quota slice above the footprint
  localparam int unsigned CHURN_GAP = 200;  // cycles between rounds of churn misses
  bit one_slice;  // one-beat reads into slice 0, else full-line reads over every slice
  bit quota;  // quotas on the hit partitions, with churn misses that move the quota flags
  line_addr_t footprint[$];
  lgn_tb_request churn[$];

  function new(string name, bit one_slice, bit quota);
    super.new(name);
    this.one_slice = one_slice;
    this.quota = quota;
  endfunction

  // With quotas, the lines of a set belong to partition set % QUOTA_PARTS
  function int unsigned part_of(line_addr_t line);
    return quota ? env.set_of_line(line) % QUOTA_PARTS : 0;
  endfunction

  function lgn_tb_request next_request();
    line_addr_t line = footprint[lgn_random::range(0, footprint.size()-1)];
    if (one_slice) begin
      return lgn_tb_request::make_read(lgn_env::addr_of(line, 32 * lgn_random::range(0, 1)), 31,
                                       part_of(line));
    end
    return lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part_of(line));
  endfunction

  // One miss of every quota partition into a random churn set
  function void send_churn();
    for (int unsigned part = 0; part < QUOTA_PARTS; part++) begin
      int unsigned set = SETS_USED + lgn_random::range(0, CHURN_SETS - 1);
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(fresh_line(QUOTA_SLICE, set)), 31, part);
      env.port[(2*part+churn.size())%lgn_pkg::NUM_PORTS].send(request);
      churn.push_back(request);
    end
  endfunction

  // Churn sets filled to every way, each partition with a quarter of the lines
  task prepare_quota();
    set_quotas((SETS_USED + CHURN_SETS * lgn_pkg::NUM_WAYS) / QUOTA_PARTS);
    for (int unsigned set = SETS_USED; set < SETS_USED + CHURN_SETS; set++) begin
      for (int unsigned k = 0; k < lgn_pkg::NUM_WAYS; k++) begin
        env.port[k%lgn_pkg::NUM_PORTS].send(lgn_tb_request::make_read(
                                            lgn_env::addr_of(env.line_in(QUOTA_SLICE, set, k)), 63,
                                            k % QUOTA_PARTS));
      end
    end
  endtask

  // DATA beats of churn misses inside the window, which the slice counts do not separate
  function int unsigned churn_beats(longint window_start);
    int unsigned beats = 0;
    foreach (churn[index]) begin
      longint cycle = churn[index].first_beat_cycle;
      if (cycle >= window_start && cycle < window_start + WINDOW) beats++;
    end
    return beats;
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
    int unsigned churn_reads = 0;
    set_budget(longint'(env.sets) + 3 * WINDOW);
    env.wait_ready();
    if (quota) prepare_quota();

    // Footprint, one line per set, loaded by misses
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      if (one_slice && slice != 0) continue;
      for (int unsigned set = 0; set < SETS_USED; set++)
      footprint.push_back(env.line_in(slice, set, 0));
    end
    foreach (footprint[index]) begin
      env.port[index%lgn_pkg::NUM_PORTS].send(lgn_tb_request::make_read(
                                              lgn_env::addr_of(footprint[index]), 63,
                                              part_of(footprint[index])));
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
      if (env.cycle == window_start) begin
        beats_by_slice(beats_at_start);
        sampling = quota;
        if (quota) fork sample_occupancy(); join_none
      end
      if (quota && env.cycle >= window_start && (env.cycle - window_start) % CHURN_GAP == 0)
        send_churn();
      foreach (env.port[index]) begin
        while (env.port[index].pending.size() < 4) env.port[index].send(next_request());
      end
      env.wait_cycles(1);
    end
    beats_by_slice(beats_at_end);
    sampling = 1'b0;
    beats_at_end[QUOTA_SLICE] -= churn_beats(window_start);
    wait_all_idle();

    // Every churn line is new, so it is read from memory once
    churn_reads = churn.size();
    if (memory_reads() - reads_before != churn_reads) begin
      fail($sformatf("%0d memory reads during the hit measurement, %0d of them for churn misses",
                     memory_reads() - reads_before, churn_reads));
    end
    if (quota) begin
      $display("PERF %s: %0d churn misses into slice %0d during the window", name, churn_reads,
               QUOTA_SLICE);
      check_quota_reached();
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
