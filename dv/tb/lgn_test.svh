virtual class lgn_test;
  typedef logic [lgn_pkg::LINE_ADDR_W-1:0] line_addr_t;

  string  name;
  lgn_env env;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task run();

  function void fail(string reason);
    lgn_report::fail(reason);
  endfunction

  function void expect_equal(longint seen, longint wanted, string what);
    if (seen != wanted) lgn_report::fail($sformatf("%s: %0d, expected %0d", what, seen, wanted));
  endfunction

  // MEMORY TRAFFIC TOTALS
  function int unsigned memory_reads();
    int unsigned total = 0;
    foreach (env.mem[slice]) total += env.mem[slice].reads;
    return total;
  endfunction

  function int unsigned memory_writes();
    int unsigned total = 0;
    foreach (env.mem[slice]) total += env.mem[slice].writes;
    return total;
  endfunction

  // SHORTHANDS
  task read(int unsigned port, line_addr_t line, int unsigned part = 0,
            output lgn_tb_request request);
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, part);
    env.port[port].execute(request);
  endtask

  task write(int unsigned port, line_addr_t line, int unsigned part = 0,
             output lgn_tb_request request);
    request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, part);
    env.port[port].execute(request);
  endtask

  // Read a line and require a hit or a miss, told by the AR count of its slice
  task read_expect(int unsigned port, line_addr_t line, bit expect_hit, string what,
                   int unsigned part = 0);
    lgn_tb_request request;
    int unsigned   slice = lgn_pkg::slice_of_line(line);
    int unsigned   reads_before = env.mem[slice].reads;
    read(port, line, part, request);
    if (expect_hit && env.mem[slice].reads != reads_before)
      fail($sformatf("%s: line %h missed, expected a hit", what, line));
    if (!expect_hit && env.mem[slice].reads == reads_before)
      fail($sformatf("%s: line %h hit, expected a miss", what, line));
  endtask

  task wait_until_quiet();
    env.drain();
  endtask
endclass
