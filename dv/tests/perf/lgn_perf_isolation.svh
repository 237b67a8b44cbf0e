// Hit rate of a reuse-friendly partition beside a streaming partition, no way masks
class lgn_perf_isolation extends lgn_perf_test;
  localparam int unsigned SETS_USED = 64;
  localparam int unsigned LINES_PER_SET = 8;
  localparam int unsigned REUSE_PART = 1;
  localparam int unsigned STREAM_PART = 2;
  localparam longint HIT_LIMIT = 100;  // a hit returns well before the memory latency

  bit pause;  // the reuse partition stops for two intervals before its measurement
  line_addr_t loop[$];  // reuse footprint in access order
  int unsigned cursor;
  bit streaming;
  bit reusing;
  int unsigned interval_misses;

  // Reuse requests of the current measurement
  lgn_tb_request measured[$];

  function new(string name, bit pause);
    super.new(name);
    this.pause = pause;
  endfunction

  // Each line of a set comes back after the other seven, a reuse gap of 7
  function void build_loop();
    for (int unsigned k = 0; k < LINES_PER_SET; k++) begin
      for (int unsigned set = 0; set < SETS_USED; set++) begin
        for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
          loop.push_back(env.line_in(slice, set, k));
        end
      end
    end
  endfunction

  // One cycle of traffic: ports 0 to 3 run the loop, ports 4 to 7 stream
  function void feed(bit measure);
    if (reusing) begin
      for (int unsigned port = 0; port < 4; port++) begin
        while (env.port[port].pending.size() < 2) begin
          lgn_tb_request request = lgn_tb_request::make_read(
              lgn_env::addr_of(loop[cursor]), 63, REUSE_PART
          );
          cursor = (cursor + 1) % loop.size();
          env.port[port].send(request);
          if (measure) measured.push_back(request);
        end
      end
    end
    if (streaming) begin
      for (int unsigned port = 4; port < 8; port++) begin
        while (env.port[port].pending.size() < 8) begin
          env.port[port].send(lgn_tb_request::make_read(
                              lgn_env::addr_of(
                                  fresh_line(
                                      lgn_random::range(0, 7), lgn_random::range(0, SETS_USED - 1))
                              ),
                              63,
                              STREAM_PART
                              ));
        end
      end
    end
  endfunction

  // Run the traffic for a number of passes over the loop
  task run_passes(int unsigned passes, bit measure);
    int unsigned target = passes * loop.size();
    int unsigned issued = 0;
    int unsigned last_cursor = cursor;
    while (issued < target) begin
      feed(measure);
      env.wait_cycles(1);
      issued += (cursor + loop.size() - last_cursor) % loop.size();
      last_cursor = cursor;
    end
  endtask

  // Run until every slice has seen the given number of memory reads
  task run_misses(longint count);
    int unsigned start[lgn_pkg::NUM_SLICES];
    bit short;
    foreach (env.mem[slice]) start[slice] = env.mem[slice].reads;
    do begin
      feed(1'b0);
      env.wait_cycles(1);
      short = 1'b0;
      foreach (env.mem[slice]) if (env.mem[slice].reads - start[slice] < count) short = 1'b1;
    end while (short);
  endtask

  task wait_reuse_idle();
    for (int unsigned port = 0; port < 4; port++) begin
      while (env.port[port].busy()) begin
        feed(1'b0);
        env.wait_cycles(1);
      end
    end
  endtask

  function real hit_rate();
    int unsigned hits = 0;
    foreach (measured[index]) begin
      lgn_tb_request request = measured[index];
      if (request.done && request.done_cycle - request.accept_cycle < HIT_LIMIT) hits++;
    end
    return real'(hits) / measured.size();
  endfunction

  virtual task run();
    real solo;
    real shared;
    env.wait_ready();
    set_memory_latency(MEMORY_LATENCY);
    foreach (env.port[index]) env.port[index].max_outstanding = 64;
    build_loop();
    interval_misses = 1 << lgn_pkg::INTERVAL_LOG2_RESET;

    // Alone: one pass to load, two measured
    reusing = 1'b1;
    run_passes(1, 1'b0);
    run_passes(2, 1'b1);
    wait_reuse_idle();
    solo = hit_rate();
    measured.delete();

    // Beside the streamer, after three intervals of learning
    streaming = 1'b1;
    run_misses(3 * interval_misses);
    if (pause) begin
      wait_reuse_idle();
      reusing = 1'b0;
      run_misses(2 * interval_misses);
      reusing = 1'b1;
    end
    run_passes(2, 1'b1);
    wait_reuse_idle();
    shared = hit_rate();
    streaming = 1'b0;
    reusing = 1'b0;
    wait_all_idle();

    $display("PERF %s: solo hit rate %0.4f, shared hit rate %0.4f, %0d sets", name, solo, shared,
             env.sets);
    report("hit rate kept beside the streamer", shared / solo, "of solo", ">=", 0.9);
  endtask
endclass
