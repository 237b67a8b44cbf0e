// Directed cases of the retry-and-credit protocol found by its protocol model
class lgn_test_credit extends lgn_test;
  string variant;
  lgn_tb_request fillers[$];

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  // Port 2 takes every READ tracker of slice 0 (and four WRITE ones) with held fills
  task fill_slice_zero(int unsigned reads, int unsigned writes);
    env.mem[0].hold_reads = 1;
    env.mem[0].interleave = 0;
    env.port[2].max_outstanding = 64;
    for (int unsigned index = 0; index < reads + writes; index++) begin
      line_addr_t line = env.line_in(0, 10 + index, 0, 8192);
      lgn_tb_request request;
      if (index < reads) request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      else request = lgn_tb_request::make_write(lgn_env::addr_of(line, 4), 9, 0);
      env.port[2].send(request);
      fillers.push_back(request);
    end
    env.wait_cycles(400);
    if (env.port[2].retried != 0)
      fail($sformatf(
           "%0d of the %0d filling requests were retried", env.port[2].retried, reads + writes));
  endtask

  task release_all();
    env.mem[0].hold_reads = 0;
    env.wait_ports_idle();
  endtask

  virtual task run();
    env.wait_ready();
    case (variant)
      "other_class": other_class();
      "grant_timeout": grant_timeout();
      "grant_before_retry": grant_before_retry();
      default: fail($sformatf("unknown credit variant %s", variant));
    endcase
  endtask

  // Let one held fill of slice 0 complete, which frees its tracker
  task release_one_fill(int unsigned settle);
    longint start = env.cycle;
    env.mem[0].release_reads = 1;
    while (env.mem[0].release_reads != 0 && env.cycle - start < 1000) env.wait_cycles(1);
    if (env.mem[0].release_reads != 0) fail("a released fill did not complete");
    env.wait_cycles(settle);
  endtask

  // A stream of READs from another port must not take every tracker owed to a WRITE. The
  // class pointer starts at READ and alternates while both classes are owed, so the first
  // freed tracker can go to a READ and the second must go to the WRITE.
  task other_class();
    lgn_tb_request write;
    int unsigned   released = 0;
    fill_slice_zero(58, 4);
    write = lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(0, 200, 0)), 63, 0);
    env.port[0].send(write);
    env.wait_cycles(50);
    if (write.retries == 0) fail("WRITE to a full slice was not retried");
    env.port[1].hold_while_owed = 0;
    env.port[1].max_outstanding = 8;
    for (int unsigned index = 0; index < 200; index++)
      env.port[1].send(lgn_tb_request::make_read(
                       lgn_env::addr_of(env.line_in(0, 220 + index, 0)), 63, 1));
    env.wait_cycles(50);
    if (env.port[1].retried == 0) fail("READs to a full slice were not retried");
    while (!write.done && released < 6) begin
      release_one_fill(200);
      released++;
    end
    if (!write.done) fail($sformatf("the retried WRITE got no tracker after %0d freed", released));
    else if (released > 2)
      fail($sformatf(
           "the retried WRITE was answered after %0d freed trackers, expected 2 at most", released
           ));
    else lgn_report::info($sformatf("WRITE answered after %0d freed trackers", released));
    release_all();
  endtask

  // A reservation that a port never uses returns after 4096 cycles and goes to the next port
  task grant_timeout();
    lgn_tb_request ignored;
    lgn_tb_request waiting;
    longint first_grant;
    longint second_grant;
    longint start;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    fill_slice_zero(58, 0);
    env.regs.clear_record(0, 0);
    env.port[0].ignore_grants = 1;
    ignored = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 300, 0)), 63, 0);
    ignored.check = 0;
    env.port[0].send(ignored);
    env.wait_cycles(30);
    waiting = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 301, 0)), 63, 0);
    env.port[1].send(waiting);
    env.wait_cycles(100);
    if (ignored.retries == 0 || waiting.retries == 0)
      fail("READs to a full slice were not retried");

    // The freed tracker goes to port 0, the first port owed
    start = env.cycle;
    env.mem[0].release_reads = 1;
    while (env.port[0].grants == 0 && env.cycle - start < 1000) env.wait_cycles(1);
    if (env.port[0].grants == 0) begin
      fail("no grant to port 0 after a fill freed a tracker");
      env.port[0].ignore_grants = 0;
      release_all();
      return;
    end
    first_grant = env.port[0].last_grant_cycle;
    if (env.port[1].grants != 0) fail("port 1 was granted before port 0");

    // Port 0 never uses it, so it times out and port 1 is granted
    while (env.port[1].grants == 0 && env.cycle - first_grant < RSV_TIMEOUT + 1000)
      env.wait_cycles(1);
    if (env.port[1].grants == 0) begin
      fail($sformatf("port 1 got no grant within %0d cycles of port 0's grant", RSV_TIMEOUT + 1000
           ));
    end else begin
      second_grant = env.port[1].last_grant_cycle;
      lgn_report::info($sformatf(
                       "port 1 granted %0d cycles after port 0", second_grant - first_grant));
      if (second_grant - first_grant < RSV_TIMEOUT || second_grant - first_grant > RSV_TIMEOUT + 64)
        fail($sformatf(
             "port 1 granted %0d cycles after port 0, expected %0d to %0d",
             second_grant - first_grant,
             RSV_TIMEOUT,
             RSV_TIMEOUT + 64
             ));
    end

    env.regs.read_record(0, 0, valid, code, count, info);
    if (!valid || code != ERR_REQ_RSV_TIMEOUT || info[2:0] != 0 || info[3] != 0)
      fail($sformatf(
           "request record valid %0b code %s info %h, expected a READ time-out of port 0",
           valid,
           code.name(),
           info
           ));
    env.port[0].ignore_grants = 0;
    release_all();
    if (waiting.rtype != RSP_DATA) fail("port 1's retried READ did not end in DATA");
  endtask

  // A grant that overtakes its RETRY must be kept. Port 0 takes no response while its
  // RETRY is due, so the grant can only come first.
  task grant_before_retry();
    lgn_tb_request probe;
    lgn_tb_request request;
    line_addr_t hot = env.line_in(1, 5, 0);
    longint start;
    read(0, hot, 0, request);
    fill_slice_zero(58, 0);
    env.port[0].max_outstanding = 64;
    env.port[0].response_ready_percent = 0;
    for (int unsigned index = 0; index < 8; index++)
      env.port[0].send(lgn_tb_request::make_read(lgn_env::addr_of(hot), 63, 0));
    probe = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 400, 0)), 63, 0);
    env.port[0].send(probe);
    start = env.cycle;
    while (probe.accept_cycle < 0 && env.cycle - start < 200) env.wait_cycles(1);
    if (probe.accept_cycle < 0) fail("the probe READ was not accepted");
    env.wait_cycles(20);

    start = env.cycle;
    env.mem[0].release_reads = 1;
    while (env.port[0].grants == 0 && env.cycle - start < 300) env.wait_cycles(1);
    env.port[0].response_ready_percent = 100;
    release_all();
    if (probe.rtype != RSP_DATA) fail("retried request did not end in DATA");
    if (probe.retries == 0) fail("case not reached: the probe READ was not retried");
    if (env.port[0].early_grants == 0) fail("case not reached: no grant came before its RETRY");
  endtask
endclass
