// Shared helpers of the target measurements
virtual class lgn_perf_test extends lgn_test;
  localparam int unsigned WINDOW = 20_000;
  localparam int unsigned MEMORY_LATENCY = 160;

  // Requests sent and not yet accounted
  lgn_tb_request in_flight[$];
  longint window_start = -1;
  longint window_end = -1;
  longint beats_in_window[lgn_pkg::NUM_SLICES];
  longint requests_in_window[lgn_pkg::NUM_SLICES];

  function new(string name);
    super.new(name);
  endfunction

  // A figure and its target, in one line. A missed target fails the test.
  function void report(string figure, real value, string unit, string relation, real target);
    bit met = (relation == ">=") ? (value >= target) : (value <= target);
    $display("PERF %s: %s = %0.3f %s, target %s %0.3f, %s (measured by make test)", name, figure,
             value, unit, relation, target, met ? "met" : "MISSED");
    if (!met)
      fail($sformatf(
           "target missed: %s = %0.3f %s, target %s %0.3f", figure, value, unit, relation, target));
  endfunction

  function void track(lgn_tb_request request);
    in_flight.push_back(request);
  endfunction

  // Count the beats of every request that completed inside the window, by slice
  function void account();
    int position = 0;
    while (position < in_flight.size()) begin
      lgn_tb_request request = in_flight[position];
      if (!request.done) begin
        position++;
        continue;
      end
      if (window_start >= 0 && request.done_cycle >= window_start &&
          (window_end < 0 || request.done_cycle < window_end)) begin
        beats_in_window[request.slice()] += request.beats_received;
        requests_in_window[request.slice()]++;
      end
      in_flight.delete(position);
    end
  endfunction

  function void set_memory_latency(int unsigned cycles);
    foreach (env.mem[slice]) begin
      env.mem[slice].latency_min = cycles;
      env.mem[slice].latency_max = cycles;
    end
  endfunction

  function int unsigned slice_reads(int unsigned slice);
    return env.mem[slice].reads;
  endfunction

  // A line far above every directed footprint, in the given slice and set
  function line_addr_t fresh_line(int unsigned slice, int unsigned set);
    return env.line_in(slice, set, 0, 32'h0100_0000 + lgn_random::range(0, 32'h3FFF_0000));
  endfunction

  task wait_all_idle();
    foreach (env.port[index]) env.port[index].wait_idle();
    env.drain();
  endtask
endclass
