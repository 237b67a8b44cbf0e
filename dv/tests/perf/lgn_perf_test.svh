// Shared helpers of the target measurements
virtual class lgn_perf_test extends lgn_test;
  localparam int unsigned WINDOW = 20_000;
  localparam int unsigned MEMORY_LATENCY = 160;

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

  // Keep every port of the mask at the given queue depth, from the generator
  task wait_all_idle();
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();
  endtask
endclass
