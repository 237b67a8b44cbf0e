// Fills per cycle under random misses with the specification's 160-cycle memory latency
class lgn_perf_miss_throughput extends lgn_perf_test;
  localparam int unsigned SETS_USED = 32;
  localparam int unsigned WARM_UP = 600;  // three memory latencies, so trackers turn over
  bit dirty;  // partial-write misses that leave dirty victims, else read misses
  bit quota;  // misses of four partitions into one slice, each partition near its quota
  int unsigned slices;  // slices that take misses, from 0 up

  function new(string name, bit dirty, bit quota);
    super.new(name);
    this.dirty = dirty;
    this.quota = quota;
    slices = quota ? 1 : lgn_pkg::NUM_SLICES;
  endfunction

  function lgn_tb_request miss_request(line_addr_t line, int unsigned part);
    if (dirty) return lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 7, part);
    return lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
  endfunction

  function int unsigned random_part();
    return quota ? lgn_random::range(0, QUOTA_PARTS - 1) : 0;
  endfunction

  // Fills completed so far, by slice
  function int unsigned fills(int unsigned slice);
    return env.mem[slice].read_beats / 2;
  endfunction

  virtual task run();
    int unsigned fills_at_start[lgn_pkg::NUM_SLICES];
    int unsigned writes_at_start[lgn_pkg::NUM_SLICES];
    int unsigned fills_at_end[lgn_pkg::NUM_SLICES];
    int unsigned writes_at_end[lgn_pkg::NUM_SLICES];
    int unsigned retries_before;
    real lowest = 1.0e9;
    real sum = 0.0;
    longint start;
    set_budget(longint'(env.sets) + 3 * WINDOW);
    env.wait_ready();
    set_memory_latency(MEMORY_LATENCY);

    // Each partition gets a quarter of the ways
    if (quota) set_quotas(SETS_USED * lgn_pkg::NUM_WAYS / QUOTA_PARTS);

    // Fill every way of the sets in use, so that each measured miss evicts a valid line
    for (int unsigned set = 0; set < SETS_USED; set++) begin
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned k = 0; k < lgn_pkg::NUM_WAYS; k++) begin
          env.port[(set+k)%lgn_pkg::NUM_PORTS].send(miss_request(
                                                    env.line_in(slice, set, k),
                                                    quota ? (set + k) % QUOTA_PARTS : 0));
        end
      end
    end
    wait_all_idle();
    $display("PERF %s: %0d ways filled by cycle %0d", name,
             SETS_USED * slices * lgn_pkg::NUM_WAYS, env.cycle);

    // Twice the trackers of the slices in flight, so that no slice runs dry. The surplus is
    // retried and resent with the credit it is granted.
    foreach (env.port[index]) env.port[index].max_outstanding = 16 * slices;
    retries_before = retries();

    // Random new lines over the slices in use, kept queued on every port
    start = env.cycle + WARM_UP;
    while (env.cycle < start + WINDOW) begin
      if (env.cycle == start) begin
        foreach (env.mem[slice]) begin
          fills_at_start[slice]  = fills(slice);
          writes_at_start[slice] = env.mem[slice].writes;
        end
        sampling = quota;
        if (quota) fork sample_occupancy(); join_none
      end
      foreach (env.port[index]) begin
        while (env.port[index].pending.size() < 8) begin
          env.port[index].send(miss_request(fresh_line(lgn_random::range(0, slices - 1),
                                                       lgn_random::range(0, SETS_USED - 1)),
                                            random_part()));
        end
      end
      env.wait_cycles(1);
    end
    foreach (env.mem[slice]) begin
      fills_at_end[slice]  = fills(slice);
      writes_at_end[slice] = env.mem[slice].writes;
    end
    sampling = 1'b0;
    wait_all_idle();

    if (quota) check_quota_reached();
    $display("PERF %s: %0d retries during the measurement", name, retries() - retries_before);
    for (int unsigned slice = 0; slice < slices; slice++) begin
      real fill_rate = real'(fills_at_end[slice] - fills_at_start[slice]) / WINDOW;
      real write_rate = real'(writes_at_end[slice] - writes_at_start[slice]) / WINDOW;
      $display("PERF %s: slice %0d %0.3f fills and %0.3f write-backs per cycle over %0d cycles",
               name, slice, fill_rate, write_rate, WINDOW);
      if (dirty && write_rate < 0.9 * fill_rate) begin
        fail($sformatf(
             "slice %0d: %0.3f write-backs per cycle against %0.3f fills",
             slice,
             write_rate,
             fill_rate
             ));
      end
      if (fill_rate < lowest) lowest = fill_rate;
      sum += fill_rate;
    end
    $display("PERF %s: mean %0.3f fills per cycle per slice", name, sum / slices);
    report("lowest slice fill rate", lowest, "fills per cycle", ">=", 0.25);
  endtask
endclass
