// Shared helpers of the target measurements
virtual class lgn_perf_test extends lgn_test;
  localparam int unsigned WINDOW = 20_000;
  localparam int unsigned MEMORY_LATENCY = 160;
  localparam int unsigned QUOTA_PARTS = 4;  // partitions 0 to 3 carry the traffic of a quota test
  localparam int unsigned QUOTA_SLICE = 0;  // the slice whose quota flags are made to change

  int unsigned quota_lines[QUOTA_PARTS];  // per slice
  bit sampling;
  int unsigned occupancy_samples;
  int unsigned at_quota[QUOTA_PARTS];
  int unsigned below_quota[QUOTA_PARTS];

  function new(string name);
    super.new(name);
  endfunction

  // The test ends with a verdict at this many cycles after reset, whatever happens
  function void set_budget(longint cycles);
    env.cycle_limit = cycles;
  endfunction

  // A figure and its target, in one line. A missed target fails the test.
  function void report(string figure, real value, string unit, string relation, real target);
    bit met = (relation == ">=") ? (value >= target) : (value <= target);
    $display("PERF %s: %s = %0.3f %s, target %s %0.3f, %s (make test, %0d sets)", name, figure,
             value, unit, relation, target, met ? "met" : "MISSED", env.sets);
    if (!met)
      fail($sformatf(
           "target missed: %s = %0.3f %s, target %s %0.3f", figure, value, unit, relation, target));
  endfunction

  function void set_memory_latency(int unsigned cycles);
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = cycles;
      env.mem[slice].latency_max = cycles;
    end
  endfunction

  function int unsigned retries();
    int unsigned total = 0;
    foreach (env.port[index]) total += env.port[index].retried;
    return total;
  endfunction

  function void beats_by_slice(output int unsigned beats[lgn_pkg::NUM_SLICES]);
    foreach (beats[slice]) beats[slice] = 0;
    foreach (env.port[index])
    foreach (beats[slice]) beats[slice] += env.port[index].beats_by_slice[slice];
  endfunction

  // A line far above every directed footprint, in the given slice and set
  function line_addr_t fresh_line(int unsigned slice, int unsigned set);
    return env.line_in(slice, set, 0, 32'h0100_0000 + lgn_random::range(0, 32'h3FFF_0000));
  endfunction

  // QUOTAS
  // Every partition's quota is its share of the lines that the quota slice holds, and the
  // last one's is one line more. With every way valid, exactly one partition is then one
  // line short of its quota. When its miss evicts a line of another partition, that one
  // becomes the one short, so the quota flags keep changing while each partition spends
  // most of the window at its quota. The pending quotas become active at the interval
  // boundary that CMD starts.
  task set_quotas(int unsigned share);
    bit slverr;
    for (int unsigned part = 0; part < QUOTA_PARTS; part++) begin
      quota_lines[part] = share + (part == QUOTA_PARTS - 1);
      env.regs.set_quota(part, quota_lines[part], slverr);
      if (slverr) fail($sformatf("quota of %0d lines for partition %0d refused", share, part));
    end
    env.regs.end_interval();
    $display("PERF %s: quotas of %0d lines per slice on partitions 0 to %0d, %0d on partition %0d",
             name, share, QUOTA_PARTS - 2, share + 1, QUOTA_PARTS - 1);
  endtask

  // Occupancy of every partition of the quota slice, read in turn over APB while sampling
  // is set
  task sample_occupancy();
    logic [lgn_pkg::APB_DATA_W-1:0] value;
    while (sampling) begin
      for (int unsigned part = 0; part < QUOTA_PARTS; part++) begin
        env.regs.read_counter(QUOTA_SLICE, lgn_pkg::CNT_OCC, part, value);
        if (value > quota_lines[part])
          fail($sformatf("partition %0d occupancy %0d above its quota of %0d at cycle %0d", part,
                         value, quota_lines[part], env.cycle));
        else if (value == quota_lines[part]) at_quota[part]++;
        else below_quota[part]++;
      end
      occupancy_samples++;
    end
  endtask

  // Every partition must be seen both at its quota and below it, so that allocations were
  // limited and the quota flags changed while the window ran
  function void check_quota_reached();
    for (int unsigned part = 0; part < QUOTA_PARTS; part++) begin
      $display("PERF %s: partition %0d at its quota in %0d and below it in %0d of %0d samples",
               name, part, at_quota[part], below_quota[part], occupancy_samples);
      if (at_quota[part] == 0 || below_quota[part] == 0)
        fail($sformatf(
             "partition %0d was not seen both at its quota and below it during the window", part));
    end
  endfunction

  // Keep every port of the mask at the given queue depth, from the generator
  task wait_all_idle();
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();
  endtask
endclass
