// Every RETRY earns its port exactly one grant once trackers free up
class lgn_test_credit_balance extends lgn_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual task run();
    lgn_tb_request fillers[$];
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    env.wait_ready();

    // FULL SLICE
    // Port 7 holds every READ tracker of slice 0 that the reserves leave, behind held fills
    env.mem[0].hold_reads = 1;
    env.mem[0].interleave = 0;
    env.port[7].max_outstanding = 64;
    for (int unsigned index = 0; index < 58; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(0, 10 + index, 0, 8192)), 63, 0);
      env.port[7].send(request);
      fillers.push_back(request);
    end
    env.wait_cycles(400);

    // RETRIED TRAFFIC
    // The other ports send reads and partial writes to slice 0, which are retried, and
    // reads to the other slices, which are not
    for (int unsigned port_index = 0; port_index < 7; port_index++) begin
      for (int unsigned index = 0; index < 6; index++) begin
        line_addr_t line = env.line_in(0, 200 + 8 * port_index + index, 1);
        if (index % 2 == 0)
          env.port[port_index].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0));
        else
          env.port[port_index].send(lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 15, 0));
        env.port[port_index].send(lgn_tb_request::make_read(
            lgn_env::addr_of(env.line_in(1 + (port_index + index) % 7, 300 + index, port_index)),
            63, 0));
      end
    end
    env.wait_cycles(600);
    if (env.port[0].retried == 0) fail("no request to the full slice was retried");

    // RELEASE
    env.mem[0].hold_reads = 0;
    env.wait_ports_idle();
    env.wait_cycles(200);

    // BALANCE
    foreach (env.port[port_index]) begin
      expect_equal(env.port[port_index].grants, env.port[port_index].retried,
                   $sformatf("grants to port %0d, against its RETRYs", port_index));
      foreach (env.port[port_index].credits[slice, cls])
        expect_equal(env.port[port_index].credits[slice][cls], 0,
                     $sformatf("unused grants of port %0d for slice %0d class %0d", port_index,
                               slice, cls));
    end

    // No request was illegal, no owed count came near its limit and every grant was used,
    // so the request error record stays empty
    env.regs.read_record(0, 0, valid, code, count, info);
    if (valid)
      fail($sformatf("request error record holds %s (count %0d) after legal retried traffic",
                     code.name(), count));
    lgn_report::info($sformatf("%0d requests retried on port 0", env.port[0].retried));
  endtask
endclass
