// Way masks, quotas, stash enables and the counters
class lgn_test_config extends lgn_test;
  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  virtual task run();
    env.wait_ready();
    case (variant)
      "waymask_dirty": waymask_dirty();
      "quota_occupancy": quota_occupancy();
      "stash_enable": stash_enable();
      default: fail($sformatf("unknown configuration variant %s", variant));
    endcase
    env.flush_at_end = 1;
  endtask

  // Partition 1 fills a set with dirty lines, then its mask leaves only four ways
  task waymask_dirty();
    bit slverr;
    lgn_tb_request request;
    env.model.exact = 1;
    for (int unsigned index = 0; index < 16; index++)
      write(0, env.line_in(6, 80, index), 1, request);
    env.regs.set_way_mask(1, 16'hF000, slverr);
    env.regs.end_interval();
    for (int unsigned index = 0; index < 12; index++) begin
      read(1, env.line_in(6, 80, 16 + index), 1, request);
      while (!env.mem[6].idle()) env.wait_cycles(1);
    end
    for (int unsigned index = 0; index < 16; index++) begin
      read(2, env.line_in(6, 80, index), 1, request);
      while (!env.mem[6].idle()) env.wait_cycles(1);
    end

    // At quota, with every own line outside the mask: no allocation
    env.regs.set_way_mask(1, 16'hFFFF, slverr);
    env.regs.end_interval();
    for (int unsigned index = 0; index < 4; index++)
      write(3, env.line_in(6, 81, index), 2, request);
    for (int unsigned index = 0; index < 12; index++)
      write(3, env.line_in(6, 81, 4 + index), 1, request);
    env.regs.set_way_mask(1, 16'h000F, slverr);
    env.regs.set_quota(1, 28, slverr);
    env.regs.end_interval();
    for (int unsigned index = 0; index < 4; index++) begin
      read(4, env.line_in(6, 81, 30 + index), 1, request);
      while (!env.mem[6].idle()) env.wait_cycles(1);
    end
    env.drain();
  endtask

  // Settled occupancy never exceeds the quota
  task quota_occupancy();
    bit slverr;
    logic [31:0] value;
    lgn_traffic_cfg cfg = new();
    env.regs.set_quota(2, 5, slverr);
    env.regs.end_interval();
    cfg.parts = '{2};
    cfg.requests_per_port = 150;
    cfg.address_lines = 2000;
    fork
      env.random_traffic(cfg);
      begin
        repeat (6) begin
          env.wait_cycles(2000);
          for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
            env.regs.read_counter(slice, CNT_OCC, 2, value);
            if (value > 5)
              fail($sformatf("slice %0d: partition 2 occupancy %0d over quota 5", slice, value));
          end
        end
      end
    join
    env.regs.set_quota(2, 2, slverr);
    env.regs.end_interval();
    env.wait_cycles(20000);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      env.regs.read_counter(slice, CNT_OCC, 2, value);
      if (value > 2)
        fail($sformatf("slice %0d: partition 2 occupancy %0d after a drain to 2", slice, value));
    end
  endtask

  // A STASH allocates only when its partition has stash enabled
  task stash_enable();
    lgn_tb_request request;
    line_addr_t line = env.line_in(7, 12, 0);
    int unsigned reads_before = env.mem[7].reads;
    int unsigned writes_before = env.mem[7].writes;
    env.port[0].execute(lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, 4));
    if (env.mem[7].writes != writes_before + 1)
      fail("STASH with stash disabled did not write memory");
    if (env.mem[7].reads != reads_before) fail("full-line STASH read memory");
    read_expect(1, line, 1'b0, "line after a STASH without allocation", 4);
    env.regs.set_stash_enable(4, 1'b1);
    env.regs.end_interval();
    line = env.line_in(7, 12, 1);
    writes_before = env.mem[7].writes;
    env.port[0].execute(lgn_tb_request::make_stash(lgn_env::addr_of(line), 63, 4));
    if (env.mem[7].writes != writes_before) fail("STASH with stash enabled wrote memory");
    read_expect(1, line, 1'b1, "line after an allocating STASH", 4);
  endtask
endclass
