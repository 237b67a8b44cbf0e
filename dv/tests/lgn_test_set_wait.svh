// Requests to one line that meet while its set has no way to give
class lgn_test_set_wait extends lgn_test;
  function new(string name);
    super.new(name);
  endfunction

  // Each port writes its own eight bytes of the line and reads it back, and every port
  // sends in the same cycle, so the first to be looked up waits for the set and the
  // others queue behind it on the line
  task line_burst(line_addr_t line, int unsigned part, int unsigned round);
    for (int unsigned port_index = 1; port_index < NUM_PORTS; port_index++) begin
      if ((port_index + round) % 3 == 0)
        env.port[port_index].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part));
      env.port[port_index].send(lgn_tb_request::make_write(
          lgn_env::addr_of(line, 8 * port_index), 7, part));
      env.port[port_index].send(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part));
    end
  endtask

  virtual task run();
    bit slverr;
    line_addr_t lines[$];
    env.wait_ready();
    env.regs.set_way_mask(5, 16'h0001, slverr);
    if (slverr) fail("way mask of partition 5 refused");
    env.regs.end_interval();

    for (int unsigned round = 0; round < 4; round++) begin
      lgn_tb_request first;
      line_addr_t line_a = env.line_in(0, 33, 2 * round);
      line_addr_t line_b = env.line_in(0, 33, 2 * round + 1);

      // ONE WAY IN FLIGHT
      env.mem[0].hold_reads = 1;
      first = lgn_tb_request::make_read(lgn_env::addr_of(line_a), 63, 5);
      env.port[0].send(first);
      env.wait_cycles(60);

      // LINE BURST
      line_burst(line_b, 5, round);
      env.wait_cycles(300 + 100 * round);
      env.port[0].send(lgn_tb_request::make_read(lgn_env::addr_of(line_b), 63, 5));
      env.mem[0].hold_reads = 0;
      env.wait_ports_idle();
      lines.push_back(line_a);
      lines.push_back(line_b);
    end

    // READ BACK
    foreach (lines[index])
      env.port[index % NUM_PORTS].send(lgn_tb_request::make_read(lgn_env::addr_of(lines[index]),
                                                                 63, 5));
    env.wait_ports_idle();
    env.flush_at_end = 1;
  endtask
endclass
