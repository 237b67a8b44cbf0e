// One request per slice in flight, so the replacement model predicts every hit, miss
// and dirty victim of the design
class lgn_test_exact extends lgn_test;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  string variant;
  int unsigned requests_per_slice = 400;
  int unsigned sets_used = 2;
  int unsigned tags_used = 24;
  int unsigned parts[$] = '{0, 1, 2};

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  task slice_stream(int unsigned slice);
    for (int unsigned count = 0; count < requests_per_slice; count++) begin
      int unsigned set = 3 + lgn_random::range(0, sets_used - 1) * 5;
      int unsigned part = parts[lgn_random::range(0, parts.size()-1)];
      line_addr_t line;
      lgn_tb_request request;
      int unsigned kind = lgn_random::range(0, 99);
      int unsigned tag;

      // Partitions reuse a few lines of their own and stream through the rest
      if (lgn_random::percent(60)) tag = part * 100 + lgn_random::range(0, 5);
      else tag = part * 100 + 6 + lgn_random::range(0, tags_used - 1);
      line = env.line_in(slice, set % env.sets, tag);
      if (kind < 55) begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
      end else if (kind < 75) begin
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
      end else if (kind < 90) begin
        int unsigned offset = lgn_random::range(0, 40);
        request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 20, part);
      end else begin
        request = lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, part);
      end
      env.port[lgn_random::range(0, 7)].execute(request);

      // A read that meets its own line in the write-back buffer is not a lookup the
      // model can predict, so every write-back ends before the next request
      while (!env.mem[slice].idle()) env.wait_cycles(1);
    end
  endtask

  virtual task run();
    bit slverr;
    env.wait_ready();

    case (variant)
      "access": env.regs.set_control(1'b0, 4, slverr);
      "miss":   env.regs.set_control(1'b1, 4, slverr);
      "masks": begin
        env.regs.set_control(1'b0, 5, slverr);
        env.regs.set_way_mask(1, 16'h00FF, slverr);
        env.regs.set_way_mask(2, 16'h0F0F, slverr);
      end
      "quota": begin
        env.regs.set_control(1'b1, 4, slverr);
        env.regs.set_quota(1, 3, slverr);
        env.regs.set_stash_enable(2, 1'b1);
      end
      "pause": begin
        // The reuse partition goes quiet for a stretch while a streamer drives misses
        env.regs.set_control(1'b0, 4, slverr);
        parts = '{0, 1};
      end
      default:  fail($sformatf("unknown exact variant %s", variant));
    endcase
    if (slverr) fail("configuration write refused");
    env.regs.end_interval();
    env.model.exact = 1;

    if (variant == "pause") begin
      fork
        slice_stream(0);
        slice_stream(1);
      join
      parts = '{1};
      fork
        slice_stream(0);
        slice_stream(1);
      join
      parts = '{0, 1};
      fork
        slice_stream(0);
        slice_stream(1);
      join
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int unsigned stream_slice = slice;
        fork
          slice_stream(stream_slice);
        join_none
      end
      wait fork;
    end
    env.drain();
    lgn_report::info($sformatf(
                     "%0d predictions, %0d hits, %0d misses, %0d write-backs",
                     env.model.predictions,
                     env.model.predicted_hits,
                     env.model.predicted_misses,
                     env.model.predicted_writebacks
                     ));
    if (env.model.predictions == 0) fail("no prediction was made");
    check_counters();
  endtask

  // Hit and miss counters of every slice against the replacement model
  task check_counters();
    logic [31:0] value;
`ifdef LGN_REPL_MODEL
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (parts[index]) begin
        int unsigned part = parts[index];
        env.regs.read_counter(slice, CNT_HIT, part, value);
        if (value != 32'(env.model.repl[slice].hit_count[part]))
          fail($sformatf(
               "slice %0d partition %0d hit counter %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].hit_count[part]
               ));
        env.regs.read_counter(slice, CNT_MISS, part, value);
        if (value != 32'(env.model.repl[slice].miss_count[part]))
          fail($sformatf(
               "slice %0d partition %0d miss counter %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].miss_count[part]
               ));
        env.regs.read_counter(slice, CNT_OCC, part, value);
        if (value != 32'(env.model.repl[slice].parts[part].occupancy))
          fail($sformatf(
               "slice %0d partition %0d occupancy %0d, model %0d",
               slice,
               part,
               value,
               env.model.repl[slice].parts[part].occupancy
               ));
      end
    end
`endif
  endtask
endclass
