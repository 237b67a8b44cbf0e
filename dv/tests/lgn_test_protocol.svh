// Retry and credit, malformed requests, resets and the register port
class lgn_test_protocol extends lgn_test;
  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  // Misses from the given ports to one slice, spread over sets or packed into one set
  task flood_slice(bit [7:0] ports, int unsigned slice, int unsigned per_port, bit one_set,
                   output lgn_tb_request requests[$]);
    for (int unsigned count = 0; count < per_port; count++) begin
      for (int unsigned index = 0; index < NUM_PORTS; index++) begin
        lgn_tb_request request;
        line_addr_t line;
        if (!ports[index]) continue;
        if (one_set) line = env.line_in(slice, 9, index * per_port + count, 8192);
        else line = env.line_in(slice, 16 + index * per_port + count, 0, 8192);
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, index % 4);
        env.port[index].send(request);
        requests.push_back(request);
      end
    end
  endtask

  function int unsigned total_retries();
    int unsigned total = 0;
    foreach (env.port[index]) total += env.port[index].retried;
    return total;
  endfunction

  function int unsigned total_grants();
    int unsigned total = 0;
    foreach (env.port[index]) total += env.port[index].grants;
    return total;
  endfunction

  task check_all_answered(lgn_tb_request requests[$], lgn_rsp_type_e wanted);
    foreach (requests[index]) begin
      if (!requests[index].done || requests[index].dropped)
        fail($sformatf("%s: never answered", requests[index].describe()));
      else if (requests[index].rtype != wanted)
        fail($sformatf(
             "%s: %s, expected %s",
             requests[index].describe(),
             requests[index].rtype.name(),
             wanted.name()
             ));
    end
  endtask

  virtual task run();
    env.wait_ready();
    case (variant)
      "retry_credit": retry_credit(1'b0);
      "retry_one_set": retry_credit(1'b1);
      "faulty_port": faulty_port();
      "malformed": malformed();
      "reset_first_cycle": reset_first_cycle();
      "apb_registers": apb_registers();
      default: fail($sformatf("unknown protocol variant %s", variant));
    endcase
  endtask

  // RETRY AND CREDIT
  task retry_credit(bit one_set);
    lgn_tb_request requests[$];
    env.mem[2].hold_reads = 1;
    flood_slice(8'hFF, 2, 12, one_set, requests);
    env.wait_cycles(4000);
    if (total_retries() == 0) fail("96 held misses to one slice drew no RETRY");
    if (env.mem[2].max_reads_outstanding > MAX_MEM_READS)
      fail(
          $sformatf(
          "%0d memory reads outstanding, limit %0d", env.mem[2].max_reads_outstanding, MAX_MEM_READS
          ));
    env.mem[2].hold_reads = 0;
    env.wait_ports_idle();
    check_all_answered(requests, RSP_DATA);
    if (total_grants() == 0) fail("no grant was seen");
    lgn_report::info($sformatf(
                     "%0d retries, %0d grants, %0d reads outstanding at most",
                     total_retries(),
                     total_grants(),
                     env.mem[2].max_reads_outstanding
                     ));
  endtask

  // A port resends without a grant and another never uses its grants; the rest must
  // still finish
  task faulty_port();
    lgn_tb_request requests[$];
    lgn_tb_request ignored[$];
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;

    env.port[6].ignore_grants = 1;
    env.mem[2].hold_reads = 1;
    flood_slice(8'h7F, 2, 12, 1'b0, requests);
    for (int index = requests.size() - 1; index >= 0; index--) begin
      if (requests[index].port == 6) begin
        requests[index].check = 0;
        ignored.push_back(requests[index]);
        requests.delete(index);
      end
    end
    env.wait_cycles(2000);
    for (int unsigned count_sent = 0; count_sent < 20; count_sent++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(2, 300 + count_sent, 0)), 63, 0
      );
      request.force_credited = 1;
      env.port[7].send(request);
    end
    env.wait_cycles(2000);
    env.mem[2].hold_reads = 0;
    env.wait_ports_idle();
    check_all_answered(requests, RSP_DATA);

    env.regs.read_record(0, 0, valid, code, count, info);
    if (!valid || count < 20)
      fail($sformatf(
           "request error record valid %0b count %0d after 20 credited requests", valid, count));
    lgn_report::info($sformatf(
                     "%0d retries, %0d grants, request record code %s count %0d",
                     total_retries(),
                     total_grants(),
                     code.name(),
                     count
                     ));
  endtask

  // MALFORMED REQUESTS
  task malformed();
    lgn_tb_request request;
    lgn_tb_request bad[$];
    line_addr_t line = env.line_in(1, 40, 0);
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    logic [31:0] status;

    request = lgn_tb_request::make_read(lgn_env::addr_of(line, 8), 7, 0);
    request.opcode = 4'h3;
    bad.push_back(request);
    request = lgn_tb_request::make_write(lgn_env::addr_of(line), 7, 0);
    request.opcode = 4'hF;
    bad.push_back(request);
    bad.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line, 60), 10, 0));
    bad.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line, 40), 40, 0));
    bad.push_back(lgn_tb_request::make_stash(lgn_env::addr_of(line, 1), 63, 0));
    bad.push_back(lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 16));
    bad.push_back(lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 255));
    request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
    request.force_credited = 1;
    bad.push_back(request);

    foreach (bad[index]) begin
      lgn_tb_request good = lgn_tb_request::make_write(lgn_env::addr_of(line, index * 4), 3, 0);
      env.port[0].execute(bad[index]);
      if (bad[index].rtype != RSP_ERROR) fail($sformatf("%s: not refused", bad[index].describe()));
      env.port[0].execute(good);
    end
    read_expect(0, line, 1'b1, "read after the refused requests");

    env.regs.read_record(0, 0, valid, code, count, info);
    if (!valid || code != ERR_REQ_OPCODE || count != bad.size() || info != 52'(lgn_env::addr_of(
            line, 8
        )))
      fail($sformatf(
           "request record valid %0b code %s count %0d info %h", valid, code.name(), count, info));
    env.regs.read_checked(REG_IRQ_STATUS, status);
    if (!status[0]) fail("IRQ_STATUS.REQ_ERR not set");
    env.regs.write_checked(REG_IRQ_ENABLE, 32'h1);
    env.wait_cycles(3);
    if (!env.apb_vif.irq_error) fail("error interrupt low with REQ_ERR set and enabled");
    env.regs.write_checked(REG_IRQ_STATUS, 32'h1);
    env.wait_cycles(3);
    if (env.apb_vif.irq_error) fail("error interrupt high after REQ_ERR was cleared");
    env.regs.clear_record(0, 0);
    env.regs.read_record(0, 0, valid, code, count, info);
    if (valid || count != 0) fail("request record not cleared");
  endtask

  // RESET
  task reset_first_cycle();
    lgn_traffic_cfg cfg = new();
    lgn_tb_request first[$];
    logic [31:0] id;
    bit slverr;
    cfg.requests_per_port = 150;
    cfg.conflict_sets = 2;
    cfg.parts = '{0, 1};

    for (int unsigned round = 0; round < 3; round++) begin
      fork
        env.random_traffic(cfg);
        begin
          env.wait_cycles(lgn_random::range(300, 1500));
          fork
            env.reset_dut(5 + round * 7);
          join_none
          env.wait_cycles(2);

          // Queued during reset, so they are offered in the first cycle after it
          for (int unsigned index = 0; index < NUM_PORTS; index++) begin
            lgn_tb_request request = lgn_tb_request::make_read(
                lgn_env::addr_of(env.line_in(index, 50 + round, 0)), 63, 0
            );
            env.port[index].send(request);
            first.push_back(request);
          end
          env.apb.read(REG_ID, id, slverr);
          if (slverr || id != LGN_ID_VALUE)
            fail($sformatf("ID read in the first cycle after reset: %h, PSLVERR %0b", id, slverr));
        end
      join

      // Answered before the next round's reset, which would drop them
      env.wait_ports_idle();
      check_all_answered(first, RSP_DATA);
      first.delete();
    end
  endtask

  // REGISTERS
  task expect_register(logic [APB_ADDR_W-1:0] addr, logic [31:0] wanted, string what);
    logic [31:0] value;
    env.regs.read_checked(addr, value);
    if (value != wanted) fail($sformatf("%s reads %h, expected %h", what, value, wanted));
  endtask

  task expect_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [31:0] keeps,
                      string what);
    bit slverr;
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    env.regs.clear_record(0, 0);
    env.regs.write(addr, data, slverr);
    if (!slverr) fail($sformatf("%s: write not refused", what));
    expect_register(addr, keeps, what);
    env.regs.read_record(0, 0, valid, code, count, info);
    if (!valid || code != ERR_REG_REFUSED || count != 1 || info[11:0] != addr ||
        info[43:12] != data)
      fail($sformatf(
           "%s: record valid %0b code %s count %0d info %h", what, valid, code.name(), count, info
           ));
  endtask

  task apb_registers();
    logic [31:0] value;
    bit slverr;
    int unsigned waits;
    int unsigned set_log2 = $clog2(env.sets);

    waits = env.apb.wait_states;
    expect_register(REG_ID, LGN_ID_VALUE, "ID");
    if (env.apb.wait_states - waits > 1) fail("ID read took more than one wait state");
    expect_register(REG_GEOMETRY, {8'd8, 8'd8, 8'd16, 8'(set_log2)}, "GEOMETRY");
    expect_register(REG_CTRL, 32'h0000_0C00, "CTRL");
    expect_register(REG_PART_BASE + 12'h030, 32'h0000_FFFF, "WAYMASK[3]");
    expect_register(REG_PART_BASE + 12'h044, 32'h7FFF_FFFF, "QUOTA[4]");
    expect_register(REG_PART_BASE + 12'h058, 32'h0, "STASH[5]");
    expect_register(REG_STATUS, 32'h0000_00FF, "STATUS after the sweep");

    expect_refused(REG_CTRL, 32'h0000_0301, 32'h0000_0C00, "CTRL interval 3");
    expect_refused(REG_CTRL, 32'h0000_1900, 32'h0000_0C00, "CTRL interval 25");
    expect_refused(REG_PART_BASE + 12'h030, 32'h0, 32'h0000_FFFF, "WAYMASK[3] empty");
    expect_refused(REG_PART_BASE + 12'h044, 32'h8000_0000, 32'h7FFF_FFFF, "QUOTA[4] negative");
    expect_refused(REG_CNT_SEL, 32'h0003_0000, 32'h0, "CNT_SEL kind 3");
    expect_refused(REG_MAINT_CMD, 32'h0000_0020, 32'h0, "MAINT_CMD op 0");
    expect_refused(REG_MAINT_CMD, 32'h0000_0023, 32'h0, "MAINT_CMD op 3");
    expect_refused(REG_MAINT_CMD, 32'h0000_0031, 32'h0, "MAINT_CMD scope 3");

    // Accepted writes read back
    env.regs.write_checked(REG_CTRL, 32'h0000_0801);
    expect_register(REG_CTRL, 32'h0000_0801, "CTRL after a write");
    env.regs.write_checked(REG_PART_BASE + 12'h030, 32'hFFFF_0F0F);
    expect_register(REG_PART_BASE + 12'h030, 32'h0000_0F0F, "WAYMASK[3] after a write");

    // Unmapped and unaligned addresses
    env.regs.clear_record(0, 0);
    env.regs.read(12'h10C, value, slverr);
    if (!slverr || value != 0)
      fail($sformatf("unmapped 0x10C: PSLVERR %0b value %h", slverr, value));
    env.regs.write(12'h012, 32'h1, slverr);
    if (!slverr) fail("unaligned write completed without PSLVERR");
    env.regs.read(12'hFFC, value, slverr);
    if (!slverr || value != 0) fail("unmapped 0xFFC: no PSLVERR");
    expect_register(REG_ERR_REQ_BASE, 32'h0, "request record after unmapped accesses");

    // Counter reads finish within 64 cycles of the access phase
    waits = env.apb.wait_states;
    env.regs.write_checked(REG_CNT_SEL, 32'h0002_0307);
    env.regs.read_checked(REG_CNT_DATA, value);
    if (env.apb.wait_states - waits > 64) fail("CNT_DATA read took more than 64 wait states");
  endtask
endclass
