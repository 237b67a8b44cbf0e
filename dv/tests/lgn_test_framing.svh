// Requests sent with more or fewer transfers than their range needs, among legal traffic
class lgn_test_framing extends lgn_test_checked;
  localparam int FRAME_CODE = 24;  // ERR_REQ_FRAME

  lgn_traffic_cfg cfg;
  lgn_tb_request illegal_sent[$];
  lgn_tb_request misframed_sent[$];
  lgn_tb_request legal_sent[$];
  int unsigned rounds = 24;

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    cfg = new();
    cfg.parts = '{0, 1, 2, 3};
    cfg.max_outstanding = 4;
    cfg.address_lines = 1024;
    set_budget(rounds * 8, 2, RSV_TIMEOUT + 20_000);
    env.full_flush_at_end = 1;
    env.wait_ready();
    env.regs.clear_all_records();

    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        case (variant)
          "frame_illegal_transfers": illegal_sequence(port);
          "frame_extra_transfer": misframed_sequence(port, 1'b1);
          "frame_missing_transfer": misframed_sequence(port, 1'b0);
          default: fail($sformatf("unknown framing test %s", variant));
        endcase
      join_none
    end
    wait fork;
    env.wait_ports_idle(env.drain_limit);

    foreach (legal_sent[index]) begin
      if (!legal_sent[index].done || legal_sent[index].dropped)
        fail($sformatf("%s: never answered", legal_sent[index].describe()));
    end
    if (variant == "frame_illegal_transfers") begin
      check_illegal();
    end else begin
      full_class(variant == "frame_extra_transfer");
      check_misframed();
    end
  endtask

  // TRAFFIC
  task wait_room(int unsigned port);
    while (env.port[port].outstanding_count() + env.port[port].pending.size() >=
           cfg.max_outstanding)
    env.wait_cycles(1);
  endtask

  // A few legal requests queued right behind the misframed one, so the first header
  // follows its last transfer in the next cycle
  task legal_burst(int unsigned port, int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      lgn_tb_request request = env.random_request(cfg, port);
      env.port[port].send(request);
      legal_sent.push_back(request);
    end
  endtask

  function int unsigned transfers_of(int unsigned round);
    case (round % 3)
      0: return 3;
      1: return 4;
      default: return lgn_random::range(5, 40);
    endcase
  endfunction

  // kind 0 opcode, 1 crossing, 2 partition, 3 credited without a reservation
  function lgn_tb_request misframed_illegal(int unsigned kind, line_addr_t line,
                                            int unsigned transfers);
    lgn_tb_request request;
    bit write = lgn_random::percent(50);
    case (kind)
      0: begin
        request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        request.opcode = 4'(lgn_random::range(3, 15));
      end
      1: begin
        if (write) request = lgn_tb_request::make_write(lgn_env::addr_of(line, 30), 40, 0);
        else request = lgn_tb_request::make_read(lgn_env::addr_of(line, 60), 10, 0);
      end
      2: begin
        if (write)
          request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63,
                                               lgn_random::range(16, 255));
        else request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63,
                                                 lgn_random::range(16, 255));
      end
      default: begin
        if (write) request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
        else request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
        request.force_credited = 1;
      end
    endcase
    request.transfers = transfers;
    request.expect_error = 1'b1;
    return request;
  endfunction

  // A credited request is illegal only while the port holds no reservation for its slice
  // and class, so that kind is sent only by a port with no credit in hand or owed
  function bit credit_kind_safe(int unsigned port);
    foreach (env.port[port].credits[slice, cls]) begin
      if (env.port[port].credits[slice][cls] != 0) return 1'b0;
      if (env.port[port].parked[slice][cls].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ILLEGAL REQUESTS
  task illegal_sequence(int unsigned port);
    for (int unsigned round = 0; round < rounds; round++) begin
      line_addr_t line = cfg.address_base[ADDR_W-1:OFFSET_W] +
          line_addr_t'(lgn_random::range(0, cfg.address_lines - 1));
      int unsigned kind = (round + port) % 4;
      lgn_tb_request request;
      wait_room(port);
      if (kind == 3 && !credit_kind_safe(port)) kind = round % 3;
      request = misframed_illegal(kind, line, transfers_of(round + port));
      env.port[port].send(request);
      illegal_sent.push_back(request);
      legal_burst(port, lgn_random::range(1, 3));
      env.wait_cycles(lgn_random::range(0, 30));
    end
  endtask

  // The code of an illegal request, checked in the specification's order
  static function lgn_err_code_e illegal_code(lgn_tb_request request);
    if (request.opcode > OPC_STASH) return ERR_REQ_OPCODE;
    if (request.crosses_line()) return ERR_REQ_CROSS;
    if (request.part >= NUM_PARTS) return ERR_REQ_PART;
    return ERR_REQ_CREDIT;
  endfunction

  // ERROR within 64 cycles of the header (no response backpressure), whatever the number
  // of transfers
  function void check_error_time(lgn_tb_request request, ref longint slowest);
    if (!request.done || request.dropped) begin
      fail($sformatf("%s: never answered", request.describe()));
      return;
    end
    if (request.done_cycle - request.accept_cycle > slowest)
      slowest = request.done_cycle - request.accept_cycle;
    if (request.done_cycle - request.accept_cycle > 64)
      fail($sformatf(
           "%s: ERROR %0d cycles after its header, %0d transfers",
           request.describe(),
           request.done_cycle - request.accept_cycle,
           request.transfers
           ));
  endfunction

  // Every illegal request is one event with its own code, and no later transfer was taken
  // as a request of its own
  task check_illegal();
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    bit known_first = 0;
    longint slowest = 0;
    settle();
    foreach (illegal_sent[index]) check_error_time(illegal_sent[index], slowest);
    env.regs.read_record(0, 0, valid, code, count, info);
    foreach (illegal_sent[index])
      if (info == 52'(illegal_sent[index].addr) && code == illegal_code(illegal_sent[index]))
        known_first = 1'b1;
    if (!valid || count != illegal_sent.size() || !known_first)
      fail($sformatf(
           "request record valid %0b code %s count %0d info %h, expected %0d events of the misframed illegal requests",
           valid,
           code.name(),
           count,
           info,
           illegal_sent.size()
           ));
    lgn_report::info($sformatf(
                     "%0d illegal requests of 3 to 40 transfers, %0d legal requests, slowest ERROR %0d cycles after the header",
                     illegal_sent.size(),
                     legal_sent.size(),
                     slowest
                     ));
  endtask

  // LEGAL REQUESTS WITH THE WRONG TRANSFER COUNT
  // Each port has lines of its own, away from the shared traffic. Half of them are written
  // first. A misframed request must get ERROR and write nothing, which the read of the
  // line that follows it on the same port checks.
  function line_addr_t own_line(int unsigned port, int unsigned round);
    return cfg.address_base[ADDR_W-1:OFFSET_W] + line_addr_t'(cfg.address_lines) +
        line_addr_t'(port * rounds + round);
  endfunction

  // Too many: a read of two to four transfers, a one-beat write or stash of two, a
  // two-beat one of three. Too few: a two-beat write or stash of one.
  function lgn_tb_request misframed(line_addr_t line, bit extra, int unsigned round);
    lgn_tb_request request;
    int unsigned offset;
    int unsigned part = round % 4;
    bit stash = round % 5 == 4;
    if (extra) begin
      case (round % 4)
        0: begin
          offset  = lgn_random::range(0, 63);
          request = lgn_tb_request::make_read(lgn_env::addr_of(line, offset), lgn_random::range(
                                              0, 63 - offset), part);
          request.transfers = lgn_random::range(2, 4);
        end
        1: begin
          offset  = lgn_random::range(0, 31);
          request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), lgn_random::range(
                                               0, 31 - offset), part);
          request.transfers = 2;
        end
        2: begin
          offset  = lgn_random::range(32, 63);
          request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), lgn_random::range(
                                               0, 63 - offset), part);
          request.transfers = 2;
        end
        default: begin
          offset  = lgn_random::range(0, 31);
          request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), 63 - offset, part);
          request.transfers = 3;
        end
      endcase
    end else begin
      offset = lgn_random::range(0, 31);
      request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), lgn_random::range(
                                           32 - offset, 63 - offset), part);
      request.transfers = 1;
    end
    if (stash && request.is_write()) request.opcode = OPC_STASH;
    request.expect_error = 1'b1;
    return request;
  endfunction

  task misframed_sequence(int unsigned port, bit extra);
    for (int unsigned round = 0; round < rounds; round++) begin
      line_addr_t line = own_line(port, round);
      lgn_tb_request request;
      lgn_tb_request check;

      if (round % 2 == 0) begin
        lgn_tb_request setup = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, round % 4);
        wait_room(port);
        env.port[port].send(setup);
        legal_sent.push_back(setup);
        wait_done(setup);
      end

      wait_room(port);
      request = misframed(line, extra, round);
      env.port[port].send(request);
      misframed_sent.push_back(request);
      check = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, round % 4);
      env.port[port].send(check);
      legal_sent.push_back(check);
      legal_burst(port, lgn_random::range(0, 3));
      env.wait_cycles(lgn_random::range(0, 30));
    end
  endtask

  // A slice whose class is full: held misses from ports 0 to 3 take every tracker the
  // class may use and draw RETRY. Port 3 misframes its requests only when it resends them
  // with credited set, so each of those uses its reservation and gets ERROR. Ports 4 to 7
  // send misframed requests of the full class, which must get ERROR rather than RETRY and
  // leave no owed credit, so those ports see no grant. After the reservation time-out no
  // ERR_REQ_RSV_TIMEOUT may follow.
  task full_class(bit extra);
    int unsigned slice = 2;
    lgn_tb_request flood[$];
    lgn_tb_request late[$];
    longint start = env.cycle;
    bit retried = 0;
    int unsigned grants_before[NUM_PORTS];

    foreach (env.port[port]) grants_before[port] = env.port[port].grants;
    env.mem[slice].hold_reads = 1;
    for (int unsigned index = 0; index < 84; index++) begin
      line_addr_t line = env.line_in(slice, 100 + index / 4, index % 4);
      int unsigned port = index % 4;
      lgn_tb_request request;
      if (extra) request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      else request = lgn_tb_request::make_write(lgn_env::addr_of(line, 8), 47, 0);
      if (port == 3) begin
        request.transfers = extra ? 2 : 1;
        request.misframe_credited = 1'b1;
      end
      env.port[port].send(request);
      flood.push_back(request);
    end
    while (!retried && env.cycle - start < 4000) begin
      env.wait_cycles(1);
      foreach (flood[index]) if (flood[index].retries != 0) retried = 1'b1;
    end
    if (!retried) fail($sformatf("84 held misses to slice %0d drew no RETRY", slice));

    for (int unsigned port = 4; port < NUM_PORTS; port++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        lgn_tb_request request = misframed(env.line_in(slice, 140 + k, port), extra,
                                           extra ? 4 * k : 1);
        env.port[port].send(request);
        late.push_back(request);
        misframed_sent.push_back(request);
      end
    end
    foreach (late[index]) expect_response(late[index], RSP_ERROR, "misframed request to a full class");
    env.mem[slice].hold_reads = 0;
    foreach (flood[index]) begin
      wait_done(flood[index]);
      if (flood[index].misframe_credited && flood[index].retries != 0)
        misframed_sent.push_back(flood[index]);
    end
    for (int unsigned port = 4; port < NUM_PORTS; port++)
      if (env.port[port].grants != grants_before[port])
        fail($sformatf("port %0d was granted %0d credits for misframed requests", port,
                       env.port[port].grants - grants_before[port]));
    env.wait_cycles(RSV_TIMEOUT + 200);
  endtask

  // Every misframed request is one ERR_REQ_FRAME event
  task check_misframed();
    bit valid;
    lgn_err_code_e code;
    int unsigned count;
    logic [51:0] info;
    bit known_first = 0;
    longint slowest = 0;
    int unsigned credited = 0;
    settle();
    foreach (misframed_sent[index]) begin
      check_error_time(misframed_sent[index], slowest);
      if (misframed_sent[index].credited) credited++;
    end
    env.regs.read_record(0, 0, valid, code, count, info);
    foreach (misframed_sent[index]) if (info == 52'(misframed_sent[index].addr)) known_first = 1'b1;
    if (!valid || int'(code) != FRAME_CODE || count != misframed_sent.size() || !known_first)
      fail($sformatf(
           "request record valid %0b code %0d count %0d info %h, expected %0d ERR_REQ_FRAME events",
           valid,
           code,
           count,
           info,
           misframed_sent.size()
           ));
    lgn_report::info($sformatf(
                     "%0d misframed requests (%0d resent with credited set), %0d legal requests, slowest ERROR %0d cycles after the header",
                     misframed_sent.size(),
                     credited,
                     legal_sent.size(),
                     slowest
                     ));
  endtask
endclass
