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

  // A stream of READs from another port must not take the tracker owed to a WRITE
  task other_class();
    lgn_tb_request write;
    longint release_cycle;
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
    release_cycle = env.cycle;
    env.mem[0].release_reads = 1;
    while (!write.done && env.cycle - release_cycle < 2000) env.wait_cycles(1);
    if (!write.done) fail("the retried WRITE got no tracker after a read fill freed one");
    else
      lgn_report::info(
          $sformatf(
          "WRITE answered %0d cycles after one fill was released", write.done_cycle - release_cycle
          ));
    release_all();
  endtask

  // A reservation that a port never uses returns after 4096 cycles and goes to the next port
  task grant_timeout();
    lgn_tb_request ignored;
    lgn_tb_request waiting;
    longint release_cycle;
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
    release_cycle = env.cycle;
    env.mem[0].release_reads = 1;
    while (!waiting.done && env.cycle - release_cycle < 6000) env.wait_cycles(1);
    if (!waiting.done) fail("port 1 got no grant after port 0's reservation timed out");
    else if (waiting.done_cycle - release_cycle < RSV_TIMEOUT)
      lgn_report::info($sformatf(
                       "port 1 answered %0d cycles after the release, before the time-out",
                       waiting.done_cycle - release_cycle
                       ));
    env.regs.read_record(0, 0, valid, code, count, info);
    if (!valid || code != ERR_REQ_RSV_TIMEOUT || info[2:0] != 0)
      fail($sformatf(
           "request record valid %0b code %s info %h, expected a time-out of port 0",
           valid,
           code.name(),
           info
           ));
    env.port[0].ignore_grants = 0;
    release_all();
  endtask

  // A grant that overtakes its RETRY on a busy response path must be kept
  task grant_before_retry();
    lgn_tb_request probe;
    lgn_tb_request request;
    line_addr_t hot = env.line_in(1, 5, 0);
    read(0, hot, 0, request);
    fill_slice_zero(58, 0);
    env.port[0].response_ready_percent = 30;
    for (int unsigned index = 0; index < 60; index++)
      env.port[0].send(lgn_tb_request::make_read(lgn_env::addr_of(hot), 63, 0));
    env.wait_cycles(20);
    probe = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 400, 0)), 63, 0);
    env.port[0].send(probe);
    env.wait_cycles(2);
    env.mem[0].release_reads = 1;
    env.wait_cycles(400);
    env.port[0].response_ready_percent = 100;
    release_all();
    if (probe.rtype != RSP_DATA) fail("retried request did not end in DATA");
    if (env.port[0].early_grants == 0) fail("case not reached: no grant came before its RETRY");
  endtask
endclass
