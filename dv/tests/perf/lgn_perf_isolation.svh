// Hit rate of a reuse-friendly partition beside a streaming partition, no way masks
class lgn_perf_isolation extends lgn_perf_test;
  localparam int unsigned SETS_USED = 64;
  localparam int unsigned LINES_PER_SET = 8;
  localparam int unsigned REUSE_PART = 1;
  localparam int unsigned STREAM_PART = 2;

  bit pause;  // the reuse partition stops for two whole intervals before its measurement
  int unsigned sets_used[SETS_USED];
  line_addr_t loop[$];  // reuse footprint in access order
  int unsigned cursor;
  bit streaming;
  bit reusing;
  longint reuse_left;  // reuse reads still to send
  longint interval_misses;

  function new(string name, bit pause);
    super.new(name);
    this.pause = pause;
  endfunction

  // Sets spread over the whole slice, one per stretch of SETS / 64, so that monitor sets
  // appear at the rate the slice has them
  function void choose_sets();
    int unsigned stretch = env.sets / SETS_USED;
    int unsigned monitor_reuse = 0;
    int unsigned monitor_stream = 0;
    foreach (sets_used[index]) begin
      sets_used[index] = index * stretch + lgn_random::range(0, stretch - 1);
      if (lgn_pkg::is_monitor_set(sets_used[index], env.set_bits())) begin
        int unsigned part = lgn_pkg::monitor_part(sets_used[index][8:0]);
        if (part == REUSE_PART) monitor_reuse++;
        if (part == STREAM_PART) monitor_stream++;
      end
    end
    $display(
        "PERF %s: %0d sets used per slice, %0d monitor sets of the reuse partition and %0d of the streaming one",
        name, SETS_USED, monitor_reuse, monitor_stream);
  endfunction

  // Each line of a set comes back after the other seven, a reuse gap of 7
  function void build_loop();
    for (int unsigned k = 0; k < LINES_PER_SET; k++) begin
      foreach (sets_used[index]) begin
        for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
          loop.push_back(env.line_in(slice, sets_used[index], k));
        end
      end
    end
  endfunction

  // One cycle of traffic: ports 0 to 3 run the loop, ports 4 to 7 stream
  function void feed();
    if (reusing) begin
      for (int unsigned port = 0; port < 4; port++) begin
        while (env.port[port].pending.size() < 2 && reuse_left > 0) begin
          env.port[port].send(lgn_tb_request::make_read(
                              lgn_env::addr_of(loop[cursor]), 63, REUSE_PART));
          cursor = (cursor + 1) % loop.size();
          reuse_left--;
        end
      end
    end
    if (streaming) begin
      for (int unsigned port = 4; port < 8; port++) begin
        while (env.port[port].pending.size() < 8) begin
          env.port[port].send(lgn_tb_request::make_read(
                              lgn_env::addr_of(
                                  fresh_line(
                                      lgn_random::range(
                                          0, 7
                                      ),
                                      sets_used[lgn_random::range(
                                          0, SETS_USED-1)])
                              ),
                              63,
                              STREAM_PART
                              ));
        end
      end
    end
  endfunction

  function int unsigned loop_reads();
    int unsigned total = 0;
    foreach (loop[index])
    if (env.reads_by_line.exists(loop[index])) total += env.reads_by_line[loop[index]];
    return total;
  endfunction

  // Every request here is a read that allocates and no line is dirty, so each miss is one
  // AR and a slice's memory reads equal its interval miss counter
  function longint boundaries_passed(int unsigned slice);
    return longint'(env.mem[slice].reads - env.reads_at_reset[slice]) / interval_misses;
  endfunction

  function void next_boundaries(output longint boundary[lgn_pkg::NUM_SLICES]);
    foreach (boundary[slice]) boundary[slice] = boundaries_passed(slice) + 1;
  endfunction

  // Keep the traffic running until every slice has passed the given boundary
  task run_until(longint boundary[lgn_pkg::NUM_SLICES]);
    bit short;
    reuse_left = 64'h7FFF_FFFF_FFFF;
    do begin
      feed();
      env.wait_cycles(1);
      short = 1'b0;
      foreach (boundary[slice]) if (boundaries_passed(slice) < boundary[slice]) short = 1'b1;
    end while (short);
  endtask

  // Send one pass over the loop and wait for its answers; the hit rate of the pass is
  // one minus its fills over its reads
  task run_pass(output real rate);
    int unsigned issued = loop.size();
    int unsigned fills_before;
    int unsigned fills;
    reuse_left = 0;
    for (int unsigned port = 0; port < 4; port++) begin
      while (env.port[port].busy()) begin
        feed();
        env.wait_cycles(1);
      end
    end
    fills_before = loop_reads();
    reuse_left   = issued;
    while (reuse_left > 0) begin
      feed();
      env.wait_cycles(1);
    end
    for (int unsigned port = 0; port < 4; port++) begin
      while (env.port[port].busy()) begin
        feed();
        env.wait_cycles(1);
      end
    end
    fills = loop_reads() - fills_before;
    rate  = 1.0 - real'(fills) / issued;
    $display("PERF %s: pass of %0d reuse reads with %0d fills ended at cycle %0d", name, issued,
             fills, env.cycle);
  endtask

  virtual task run();
    real solo;
    real shared;
    real settle;
    longint boundary[lgn_pkg::NUM_SLICES];
    set_budget(longint'(env.sets) + (pause ? 200_000 : 120_000));
    env.wait_ready();
    set_memory_latency(MEMORY_LATENCY);
    env.count_reads_by_line = 1'b1;
    foreach (env.port[index]) env.port[index].max_outstanding = 64;
    choose_sets();
    build_loop();
    interval_misses = longint'(1) << lgn_pkg::INTERVAL_LOG2_RESET;

    // Alone: one pass to load, one measured
    reusing = 1'b1;
    run_pass(settle);
    run_pass(solo);

    // Beside the streamer. Its first interval is miss-only and the next one makes it
    // thrashing, so the measurement starts after two boundaries in every slice.
    streaming = 1'b1;
    next_boundaries(boundary);
    foreach (boundary[slice]) boundary[slice]++;
    run_until(boundary);
    run_pass(settle);
    if (pause) begin
      // Stop, and resume two boundaries after the next one, so that every slice has two
      // whole intervals with no access by the reuse partition. The pass right after the
      // pause is the one measured.
      reusing = 1'b0;
      for (int unsigned port = 0; port < 4; port++) begin
        while (env.port[port].busy()) begin
          feed();
          env.wait_cycles(1);
        end
      end
      next_boundaries(boundary);
      foreach (boundary[slice]) boundary[slice] += 2;
      run_until(boundary);
      reusing = 1'b1;
      $display("PERF %s: reuse partition paused until cycle %0d", name, env.cycle);
    end
    run_pass(shared);
    streaming = 1'b0;
    reusing   = 1'b0;
    wait_all_idle();

    $display("PERF %s: solo hit rate %0.4f, shared hit rate %0.4f (pass before it %0.4f), %0d sets",
             name, solo, shared, settle, env.sets);
    report("hit rate kept beside the streamer", shared / solo, "of solo", ">=", 0.9);
  endtask
endclass
