// Main-path checks on one port with no injected backpressure or errors
class lgn_test_smoke extends lgn_test;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  string step;

  function new(string name, string step);
    super.new(name);
    this.step = step;
  endfunction

  task access (lgn_tb_request request, bit expect_memory_read, string what);
    int unsigned reads_before = memory_reads();
    env.port[0].execute(request);
    if (request.dropped) fail($sformatf("%s: request dropped", what));
    if ((memory_reads() != reads_before) != expect_memory_read)
      fail($sformatf(
           "%s: %0d memory reads, expected %s",
           what,
           memory_reads() - reads_before,
           expect_memory_read ? "at least one" : "none"
           ));
  endtask

  virtual task run();
    line_addr_t line = env.line_in(3, 17, 0);
    logic [ADDR_W-1:0] addr = lgn_env::addr_of(line);
    lgn_tb_request request;
    env.wait_ready();

    case (step)
      "read_miss": begin
        access (lgn_tb_request::make_read(addr, 63, 0), 1, "read miss");
      end
      "read_hit": begin
        access (lgn_tb_request::make_read(addr, 63, 0), 1, "first read");
        access (lgn_tb_request::make_read(addr, 63, 0), 0, "second read");
        access (lgn_tb_request::make_read(addr + 40, 7, 0), 0, "read of beat 1");
      end
      "write_hit": begin
        access (lgn_tb_request::make_read(addr, 63, 0), 1, "read miss");
        access (lgn_tb_request::make_write(addr, 63, 0), 0, "full write hit");
        access (lgn_tb_request::make_write(addr + 8, 3, 0), 0, "partial write hit");
        access (lgn_tb_request::make_read(addr, 63, 0), 0, "read back");
      end
      "write_miss": begin
        access (lgn_tb_request::make_write(addr, 63, 0), 0, "full write miss");
        access (lgn_tb_request::make_read(addr, 63, 0), 0, "read back");
        line = env.line_in(5, 100, 0);
        addr = lgn_env::addr_of(line);
        access (lgn_tb_request::make_write(addr + 33, 9, 0), 1, "partial write miss");
        access (lgn_tb_request::make_read(addr, 63, 0), 0, "read back");
      end
      "partial_write": begin
        request = lgn_tb_request::make_write(addr, 63, 0);
        foreach (request.strobe[index]) request.strobe[index] = (index % 3) == 0;
        access (request, 1, "sparse write miss");
        request = lgn_tb_request::make_write(addr + 5, 20, 0);
        foreach (request.strobe[index]) if (index % 2 == 0) request.strobe[index] = 0;
        access (request, 0, "sparse write hit");
        access (lgn_tb_request::make_read(addr, 63, 0), 0, "read back");
      end
      "two_beat_read": begin
        access (lgn_tb_request::make_read(addr + 16, 31, 0), 1, "two-beat read miss");
        request = lgn_tb_request::make_read(addr + 30, 3, 0);
        access (request, 0, "two-beat read hit");
        if (request.beats_received != 2) fail("read of bytes 30 to 33 did not return two beats");
        request = lgn_tb_request::make_read(addr + 32, 0, 0);
        access (request, 0, "one byte of beat 1");
        if (request.beats_received != 1) fail("read of byte 32 did not return one beat");
      end
      default: fail($sformatf("unknown smoke step %s", step));
    endcase
  endtask
endclass
