// Resets of several lengths under traffic, with both interrupts high and APB accesses
// queued across the release of rst_ni
class lgn_test_reset_outputs extends lgn_test_checked;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned OUTPUT_GROUPS = 11;
  localparam longint WAIT_LIMIT = 4000;

  int unsigned lengths[ROUNDS] = '{1, 2, 3, 6, 17, 40};
  int unsigned targets[ROUNDS] = '{4, 5, 1, 3, 4, 1};  // group on offer when reset comes
  bit [OUTPUT_GROUPS-1:0] seen_high;  // high in the cycle before some reset

  function new(string name);
    super.new(name, name);
  endfunction

  virtual task run();
    set_budget(0, 0, ROUNDS * (env.sets + 6000));
    env.wait_ready();
    for (int unsigned round = 0; round < ROUNDS && !lgn_report::finish_requested; round++)
      reset_round(round);
    coverage();
    read_back_all();
  endtask

  // OUTPUT LEVELS
  // The groups that the bench checks in every reset cycle, sampled after the bench has
  // driven and sampled the cycle
  bit [OUTPUT_GROUPS-1:0] sampled;

  function bit [OUTPUT_GROUPS-1:0] outputs_high();
    bit [OUTPUT_GROUPS-1:0] high = '0;
    foreach (env.port[index]) begin
      high[0] |= env.port[index].vif.req_ready;
      high[1] |= env.port[index].vif.rsp_valid;
      high[2] |= env.port[index].vif.grant != 0;
    end
    foreach (env.mem[slice]) begin
      high[3] |= env.mem[slice].vif.ar_valid;
      high[4] |= env.mem[slice].vif.aw_valid;
      high[5] |= env.mem[slice].vif.w_valid;
      high[6] |= env.mem[slice].vif.r_ready;
      high[7] |= env.mem[slice].vif.b_ready;
    end
    high[8]  = env.apb_vif.pready;
    high[9]  = env.apb_vif.irq_error;
    high[10] = env.apb_vif.irq_maint;
    return high;
  endfunction

  task next_sample();
    @(negedge env.clock_vif.clk_i);
    #2;
    sampled = outputs_high();
  endtask

  // ROUND
  // Traffic runs on every port with backpressure on the response ports and every AXI
  // channel. An illegal request and a clean by address raise both interrupts, and reset
  // follows a cycle with a response or an AXI address or write transfer on offer.
  // Requests and an APB read queued during reset are offered from the cycle rst_ni rises.
  task reset_round(int unsigned round);
    lgn_traffic_cfg cfg = new();
    lgn_tb_request first[$];
    cfg.requests_per_port = 150;
    cfg.conflict_sets = 4;
    cfg.conflict_set_base = 20 + 4 * round;
    cfg.parts = '{0, 1};
    foreach (env.port[index]) env.port[index].response_ready_percent = 70;
    foreach (env.mem[slice]) begin
      env.mem[slice].ar_ready_percent = 40;
      env.mem[slice].aw_ready_percent = 40;
      env.mem[slice].w_ready_percent  = 40;
      env.mem[slice].r_valid_percent  = 70;
      env.mem[slice].b_valid_percent  = 70;
    end
    env.regs.irq_enable(32'hF);

    fork
      env.random_traffic(cfg);
      begin
        env.wait_cycles(lgn_random::range(200, 600));
        raise_interrupts(round);
        reset_in_traffic(round, first);
      end
    join
    env.wait_ports_idle();
    foreach (first[index]) begin
      if (!first[index].done || first[index].dropped)
        fail($sformatf("round %0d: %s queued during reset, never answered", round,
                       first[index].describe()));
      else if (first[index].rtype != RSP_DATA)
        fail($sformatf("round %0d: %s queued during reset got %s", round, first[index].describe(),
                       first[index].rtype.name()));
    end
  endtask

  task raise_interrupts(int unsigned round);
    lgn_tb_request illegal;
    bit slverr;
    longint start = env.cycle;
    illegal = lgn_tb_request::make(4'(3 + round), lgn_env::addr_of(env.line_in(round, 90, 0)), 0, 0);
    env.port[round % NUM_PORTS].send(illegal);
    env.regs.maintenance(MT_OP_CLEAN, MT_SCOPE_ADDR, 0, lgn_env::addr_of(env.line_in(round, 21, 0)),
                         env.regs.maint_limit(), slverr);
    if (slverr) fail($sformatf("round %0d: clean by address refused", round));
    while (!(env.apb_vif.irq_error && env.apb_vif.irq_maint)) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail($sformatf("round %0d: interrupts %b%b %0d cycles after an illegal request and a clean",
                       round, env.apb_vif.irq_maint, env.apb_vif.irq_error, WAIT_LIMIT));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task reset_in_traffic(int unsigned round, ref lgn_tb_request first[$]);
    bit [OUTPUT_GROUPS-1:0] high;
    int unsigned waits_before;
    logic [31:0] value;
    bit slverr;

    // A cycle with a transfer of the round's kind on offer, or any transfer. rst_ni
    // falls one cycle after the sample.
    next_sample();
    for (int unsigned count = 0; count < 1000 && !sampled[targets[round]]; count++) next_sample();
    for (int unsigned count = 0; count < 400 && (sampled & OUTPUT_GROUPS'('b11_1010)) == 0; count++)
      next_sample();
    high = sampled;
    seen_high |= high;
    lgn_report::info($sformatf("round %0d: reset of %0d cycles, outputs high in the cycle before it %b",
                               round, lengths[round], high));
    fork
      env.reset_dut(lengths[round]);
    join_none
    while (!env.in_reset) env.wait_cycles(1);

    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      lgn_tb_request request = lgn_tb_request::make_read(
          lgn_env::addr_of(env.line_in(index, 80 + round, 0)), 63, 0);
      env.port[index].send(request);
      first.push_back(request);
    end

    // The first access phase falls in the second synchronizer cycle, so it needs at least
    // one wait state. Once the logic is out of reset it may take as long as a new access,
    // a setup cycle and one wait state.
    waits_before = env.apb.wait_states;
    env.apb.read(REG_ID, value, slverr);
    if (slverr || value != LGN_ID_VALUE)
      fail($sformatf("round %0d: ID read across the release: %h, PSLVERR %0b", round, value, slverr));
    if (env.apb.wait_states - waits_before < 1 || env.apb.wait_states - waits_before > 3)
      fail($sformatf("round %0d: ID read across the release took %0d wait states, expected 1 to 3",
                     round, env.apb.wait_states - waits_before));
    if (env.apb_vif.irq_error || env.apb_vif.irq_maint)
      fail($sformatf("round %0d: interrupts %b%b after reset", round, env.apb_vif.irq_maint,
                     env.apb_vif.irq_error));
    env.regs.read_checked(REG_IRQ_STATUS, value);
    if (value != 0) fail($sformatf("round %0d: IRQ_STATUS %h after reset", round, value));
    env.regs.read_checked(REG_IRQ_ENABLE, value);
    if (value != 0) fail($sformatf("round %0d: IRQ_ENABLE %h after reset", round, value));
    env.regs.read_checked(REG_MAINT_STATUS, value);
    if (value != 0) fail($sformatf("round %0d: MAINT_STATUS %h after reset", round, value));
    env.wait_ready();
  endtask

  // Every group that the reset check judges must have been high before some reset, or
  // the check was not exercised on it. Grants are single-cycle pulses and PREADY is high
  // only at the end of an access, so those two are reported and not required.
  function void coverage();
    bit [OUTPUT_GROUPS-1:0] required = OUTPUT_GROUPS'('b110_1111_1011);
    lgn_report::info($sformatf("outputs seen high before a reset %b, required %b", seen_high,
                               required));
    if ((seen_high & required) != required)
      fail($sformatf("outputs %b were never high before a reset", required & ~seen_high));
  endfunction
endclass
