// Fills per cycle under random misses with the specification's 160-cycle memory latency
class lgn_perf_miss_throughput extends lgn_perf_test;
  localparam int unsigned SETS_USED = 128;
  bit dirty;  // partial-write misses that leave dirty victims, else read misses

  function new(string name, bit dirty);
    super.new(name);
    this.dirty = dirty;
  endfunction

  function lgn_tb_request miss_request(line_addr_t line);
    if (dirty) return lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 7, 0);
    return lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
  endfunction

  virtual task run();
    int unsigned reads_at_start[lgn_pkg::NUM_SLICES];
    int unsigned writes_at_start[lgn_pkg::NUM_SLICES];
    real lowest = 1.0e9;
    real sum = 0.0;
    longint start;
    env.wait_ready();
    set_memory_latency(MEMORY_LATENCY);
    foreach (env.port[index]) env.port[index].max_outstanding = 128;

    // Fill every way of the sets in use, so that each measured miss evicts a valid line
    for (int unsigned set = 0; set < SETS_USED; set++) begin
      for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
        for (int unsigned k = 0; k < lgn_pkg::NUM_WAYS; k++) begin
          env.port[(set+k)%lgn_pkg::NUM_PORTS].send(miss_request(env.line_in(slice, set, k)));
        end
      end
    end
    wait_all_idle();

    // Random new lines over all slices, kept queued on every port
    start = env.cycle + 2000;
    while (env.cycle < start + WINDOW) begin
      if (env.cycle == start) begin
        foreach (env.mem[slice]) begin
          reads_at_start[slice]  = env.mem[slice].reads;
          writes_at_start[slice] = env.mem[slice].writes;
        end
      end
      foreach (env.port[index]) begin
        while (env.port[index].pending.size() < 8) begin
          env.port[index].send(
              miss_request(fresh_line(lgn_random::range(0, 7), lgn_random::range(0, SETS_USED - 1))
              ));
        end
      end
      env.wait_cycles(1);
    end

    foreach (env.mem[slice]) begin
      real fills = real'(env.mem[slice].reads - reads_at_start[slice]) / WINDOW;
      real write_backs = real'(env.mem[slice].writes - writes_at_start[slice]) / WINDOW;
      $display("PERF %s: slice %0d %0.3f fills and %0.3f write-backs per cycle", name, slice,
               fills, write_backs);
      if (dirty && write_backs < 0.9 * fills) begin
        fail($sformatf(
             "slice %0d: %0.3f write-backs per cycle against %0.3f fills", slice, write_backs, fills
             ));
      end
      if (fills < lowest) lowest = fills;
      sum += fills;
    end
    wait_all_idle();
    $display("PERF %s: mean %0.3f fills per cycle per slice", name, sum / lgn_pkg::NUM_SLICES);
    report("lowest slice fill rate", lowest, "fills per cycle", ">=", 0.25);
  endtask
endclass
