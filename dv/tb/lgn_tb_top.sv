module lgn_tb_top;
  import lgn_pkg::*;
  import lgn_tb_pkg::*;
  import lgn_tests_pkg::*;

  parameter int unsigned SETS = 512;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // INTERFACES
  lgn_clock_if clock_if (.clk_i(clk));
  lgn_port_if port_if[NUM_PORTS] (.clk_i(clk));
  lgn_axi_if axi_if[NUM_SLICES] (.clk_i(clk));
  lgn_apb_if apb_if (.clk_i(clk));

  virtual lgn_port_if port_vif[NUM_PORTS];
  virtual lgn_axi_if axi_vif[NUM_SLICES];

  // DESIGN PORTS
  logic [NUM_PORTS-1:0] port_llc_req_valid;
  logic [NUM_PORTS-1:0] llc_port_req_ready;
  lgn_req_t [NUM_PORTS-1:0] port_llc_req;
  logic [NUM_PORTS-1:0] llc_port_rsp_valid;
  logic [NUM_PORTS-1:0] port_llc_rsp_ready;
  lgn_rsp_t [NUM_PORTS-1:0] llc_port_rsp;
  logic [NUM_PORTS-1:0][GRANT_W-1:0] llc_port_grant;

  logic [NUM_SLICES-1:0] llc_mem_ar_valid;
  logic [NUM_SLICES-1:0] mem_llc_ar_ready;
  lgn_axi_ax_t [NUM_SLICES-1:0] llc_mem_ar;
  logic [NUM_SLICES-1:0] llc_mem_aw_valid;
  logic [NUM_SLICES-1:0] mem_llc_aw_ready;
  lgn_axi_ax_t [NUM_SLICES-1:0] llc_mem_aw;
  logic [NUM_SLICES-1:0] llc_mem_w_valid;
  logic [NUM_SLICES-1:0] mem_llc_w_ready;
  lgn_axi_w_t [NUM_SLICES-1:0] llc_mem_w;
  logic [NUM_SLICES-1:0] mem_llc_r_valid;
  logic [NUM_SLICES-1:0] llc_mem_r_ready;
  lgn_axi_r_t [NUM_SLICES-1:0] mem_llc_r;
  logic [NUM_SLICES-1:0] mem_llc_b_valid;
  logic [NUM_SLICES-1:0] llc_mem_b_ready;
  lgn_axi_b_t [NUM_SLICES-1:0] mem_llc_b;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_llc_req_valid[p] = port_if[p].req_valid;
    assign port_llc_req[p] = port_if[p].req;
    assign port_if[p].req_ready = llc_port_req_ready[p];
    assign port_if[p].rsp_valid = llc_port_rsp_valid[p];
    assign port_if[p].rsp = llc_port_rsp[p];
    assign port_llc_rsp_ready[p] = port_if[p].rsp_ready;
    assign port_if[p].grant = llc_port_grant[p];
    initial port_vif[p] = port_if[p];
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign axi_if[s].ar_valid = llc_mem_ar_valid[s];
    assign axi_if[s].ar = llc_mem_ar[s];
    assign mem_llc_ar_ready[s] = axi_if[s].ar_ready;
    assign axi_if[s].aw_valid = llc_mem_aw_valid[s];
    assign axi_if[s].aw = llc_mem_aw[s];
    assign mem_llc_aw_ready[s] = axi_if[s].aw_ready;
    assign axi_if[s].w_valid = llc_mem_w_valid[s];
    assign axi_if[s].w = llc_mem_w[s];
    assign mem_llc_w_ready[s] = axi_if[s].w_ready;
    assign mem_llc_r_valid[s] = axi_if[s].r_valid;
    assign mem_llc_r[s] = axi_if[s].r;
    assign axi_if[s].r_ready = llc_mem_r_ready[s];
    assign mem_llc_b_valid[s] = axi_if[s].b_valid;
    assign mem_llc_b[s] = axi_if[s].b;
    assign axi_if[s].b_ready = llc_mem_b_ready[s];
    initial axi_vif[s] = axi_if[s];
  end

  // DESIGN
  lgn_llc #(
      .SETS(SETS)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (clock_if.rst_n),
      .port_llc_req_valid_i(port_llc_req_valid),
      .llc_port_req_ready_o(llc_port_req_ready),
      .port_llc_req_i      (port_llc_req),
      .llc_port_rsp_valid_o(llc_port_rsp_valid),
      .port_llc_rsp_ready_i(port_llc_rsp_ready),
      .llc_port_rsp_o      (llc_port_rsp),
      .llc_port_grant_o    (llc_port_grant),
      .llc_mem_ar_valid_o  (llc_mem_ar_valid),
      .mem_llc_ar_ready_i  (mem_llc_ar_ready),
      .llc_mem_ar_o        (llc_mem_ar),
      .llc_mem_aw_valid_o  (llc_mem_aw_valid),
      .mem_llc_aw_ready_i  (mem_llc_aw_ready),
      .llc_mem_aw_o        (llc_mem_aw),
      .llc_mem_w_valid_o   (llc_mem_w_valid),
      .mem_llc_w_ready_i   (mem_llc_w_ready),
      .llc_mem_w_o         (llc_mem_w),
      .mem_llc_r_valid_i   (mem_llc_r_valid),
      .llc_mem_r_ready_o   (llc_mem_r_ready),
      .mem_llc_r_i         (mem_llc_r),
      .mem_llc_b_valid_i   (mem_llc_b_valid),
      .llc_mem_b_ready_o   (llc_mem_b_ready),
      .mem_llc_b_i         (mem_llc_b),
      .apb_llc_psel_i      (apb_if.psel),
      .apb_llc_penable_i   (apb_if.penable),
      .apb_llc_pwrite_i    (apb_if.pwrite),
      .apb_llc_paddr_i     (apb_if.paddr),
      .apb_llc_pwdata_i    (apb_if.pwdata),
      .apb_llc_pstrb_i     (apb_if.pstrb),
      .apb_llc_pprot_i     (apb_if.pprot),
      .llc_apb_pready_o    (apb_if.pready),
      .llc_apb_prdata_o    (apb_if.prdata),
      .llc_apb_pslverr_o   (apb_if.pslverr),
      .llc_irq_error_o     (apb_if.irq_error),
      .llc_irq_maint_o     (apb_if.irq_maint)
  );

  // OUTPUTS IN RESET
  // rst_ni is released through two flops, so the logic stays in reset until the second
  // rising edge after rst_ni rises. Until then every valid and ready output, the grants,
  // PREADY and both interrupts must be low. The check at a rising edge judges the cycle
  // that the edge ends. The cycle before the first rising edge is not judged, because a
  // flop reset from a synchronizer whose random initial value is already low sees no
  // reset edge before that clock in simulation.
  localparam int unsigned RESET_OUTPUTS = 11;

  logic [1:0] reset_stages;
  bit [RESET_OUTPUTS-1:0] reset_reported;
  bit clock_seen;

  always_ff @(posedge clk or negedge clock_if.rst_n) begin
    if (!clock_if.rst_n) reset_stages <= '0;
    else reset_stages <= {reset_stages[0], 1'b1};
  end

  function automatic string reset_output_name(int unsigned index);
    case (index)
      0: return "llc_port_req_ready_o";
      1: return "llc_port_rsp_valid_o";
      2: return "llc_port_grant_o";
      3: return "llc_mem_ar_valid_o";
      4: return "llc_mem_aw_valid_o";
      5: return "llc_mem_w_valid_o";
      6: return "llc_mem_r_ready_o";
      7: return "llc_mem_b_ready_o";
      8: return "llc_apb_pready_o";
      9: return "llc_irq_error_o";
      default: return "llc_irq_maint_o";
    endcase
  endfunction

  function automatic logic [NUM_PORTS*GRANT_W-1:0] reset_output_value(int unsigned index);
    case (index)
      0: return (NUM_PORTS * GRANT_W)'(llc_port_req_ready);
      1: return (NUM_PORTS * GRANT_W)'(llc_port_rsp_valid);
      2: return llc_port_grant;
      3: return (NUM_PORTS * GRANT_W)'(llc_mem_ar_valid);
      4: return (NUM_PORTS * GRANT_W)'(llc_mem_aw_valid);
      5: return (NUM_PORTS * GRANT_W)'(llc_mem_w_valid);
      6: return (NUM_PORTS * GRANT_W)'(llc_mem_r_ready);
      7: return (NUM_PORTS * GRANT_W)'(llc_mem_b_ready);
      8: return (NUM_PORTS * GRANT_W)'(apb_if.pready);
      9: return (NUM_PORTS * GRANT_W)'(apb_if.irq_error);
      default: return (NUM_PORTS * GRANT_W)'(apb_if.irq_maint);
    endcase
  endfunction

  always @(posedge clk) begin
    logic [NUM_PORTS*GRANT_W-1:0] value;
    if (!clock_seen) begin
      clock_seen = 1'b1;
    end else if (!reset_stages[1]) begin
      for (int unsigned index = 0; index < RESET_OUTPUTS; index++) begin
        value = reset_output_value(index);
        if (value != 0 && !reset_reported[index]) begin
          reset_reported[index] = 1'b1;
          lgn_report::fail($sformatf(
                           "%s is %0h %s, expected 0", reset_output_name(index), value,
                           clock_if.rst_n ? $sformatf(
                               "in synchronizer cycle %0d after rst_ni rose", reset_stages[0] ? 2 : 1
                           ) : "while rst_ni is low"));
        end
      end
    end else begin
      reset_reported = '0;
    end
  end

  // CYCLE WATCHDOG
  // A fixed budget is given by +CYCLES. Otherwise the budget follows the test's traffic:
  // it ends twice the specification's response bound after the last accepted response or
  // completed memory transaction, so a test runs as long as it makes progress and a hang
  // ends within 2T cycles. RETRY responses are not progress. A full walk over 2048 sets
  // can take longer than 2T with no memory traffic, so while the bench waits on a
  // maintenance command its own limit (maint_limit) decides instead.
  import "DPI-C" function void lgn_dump_set(input int value);

  function automatic longint unsigned accepted_requests(lgn_env env);
    longint unsigned total = 0;
    foreach (env.port[index]) total += env.port[index].accepted;
    return total;
  endfunction

  function automatic longint unsigned memory_transactions(lgn_env env);
    longint unsigned total = 0;
    foreach (env.mem[slice]) total += env.mem[slice].reads + env.mem[slice].writes;
    return total;
  endfunction

  // T = 64 (2L + 128) + S, with L at least the bench memory's nominal 160 cycles
  function automatic longint unsigned response_bound();
    longint unsigned latency = (lgn_report::latency_bound > 160) ? lgn_report::latency_bound : 160;
    return 64 * (2 * latency + 128) + longint'(lgn_report::stall_cycles);
  endfunction

  task automatic dump_state(lgn_env env);
    foreach (env.port[index]) begin
      $display("DUMP port %0d: %0d sent, %0d accepted, %0d retried, %0d outstanding", index,
               env.port[index].sent, env.port[index].accepted, env.port[index].retried,
               env.port[index].outstanding_count());
    end
    foreach (env.mem[slice]) $display("DUMP memory %s", env.mem[slice].describe());
    // The slices' checkers print their trackers and ingress state at the next rising edge,
    // and the request is raised at a falling edge so that exactly one rising edge sees it
    @(negedge clk);
    lgn_dump_set(1);
    @(posedge clk);
    #1;
    lgn_dump_set(0);
    lgn_report::dumps++;
  endtask

  task automatic run_watchdog(lgn_env env, longint unsigned fixed_budget);
    longint unsigned cycles = 0;
    longint unsigned budget = fixed_budget;
    longint unsigned progress = 0;
    longint unsigned seen;
    forever begin
      @(posedge clk);
      cycles++;
      if (fixed_budget == 0 && cycles % 64 == 0) begin
        seen = accepted_requests(env) + memory_transactions(env) + lgn_report::maint_polls;
        if (seen != progress || budget == 0) begin
          progress = seen;
          budget   = cycles + 2 * response_bound();
        end
      end
      if (budget != 0 && cycles >= budget) begin
        $display(
            "TEST FAILED: cycle budget of %0d cycles used (%0d requests accepted, %0d memory transactions)",
            budget, accepted_requests(env), memory_transactions(env));
        dump_state(env);
        $finish;
      end

      // A failed response bound, the test's own cycle limit or a hung maintenance command
      if (lgn_report::dump_requested) begin
        lgn_report::dump_requested = 1'b0;
        $display("INFO: state dump at cycle %0d after: %s", env.cycle, lgn_report::first_reason);
        dump_state(env);
        if (lgn_report::finish_requested) begin
          $display("TEST FAILED: %s", lgn_report::first_reason);
          $finish;
        end
      end
    end
  endtask

  // TEST
  initial begin
    string test_name;
    int unsigned seed;
    longint unsigned limit;
    longint unsigned budget;
    lgn_env env;
    lgn_test test;

    // Start high and drop at 1 ns so that every asynchronous reset sees an edge before the
    // first clock, whatever the random initial state.
    clock_if.rst_n = 1'b1;
    seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($value$plusargs("SEED=%d", seed));
    lgn_random::seed(seed);
    #1;
    clock_if.rst_n = 1'b0;
    env = new(SETS, seed, clock_if, port_vif, axi_vif, apb_if);
    if ($value$plusargs("CYCLE_LIMIT=%d", limit)) env.cycle_limit = limit;
    if ($test$plusargs("VERBOSE")) lgn_report::verbosity = 1;
    if ($value$plusargs("TRACE_LINE=%h", lgn_report::trace_line)) lgn_report::tracing = 1'b1;
    test = lgn_select_test(test_name);
    if (test == null) begin
      $display("TEST FAILED: unknown test '%s'", test_name);
      $finish;
    end
    test.env = env;
    budget   = 0;
    void'($value$plusargs("CYCLES=%d", budget));
    $display("INFO: test %s seed %0d sets %0d", test_name, seed, SETS);
    fork
      env.run_clock();
      run_watchdog(env, budget);
    join_none
    // The test runs in a process of its own, so that a wait fork in a test waits only for
    // the test's own threads and not for the clock and the watchdog.
    fork
      test.run();
    join
    env.finish();
    if (lgn_report::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", lgn_report::first_reason);
    $finish;
  end
endmodule
