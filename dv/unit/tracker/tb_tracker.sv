// Testbench of the trackers of one slice with behavioural neighbours and a reference model.
module tb_tracker
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 512,
    parameter int unsigned TRACKERS = NUM_TRK
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned MEM_READS = TRACKERS * 3 / 4;
  localparam int unsigned WAKE_BOUND = 400;  // cycles from a wake cause to the wake
  localparam int unsigned FREE_BOUND = 6;  // cycles from the last duty to the free flag
  localparam int unsigned FREE_COUNT_LAG = 2;  // cycles from the last duty to the class count
  localparam int unsigned FREE_COUNT_LAG_B = 3;  // the same when the last duty is a B
  localparam int unsigned EVENT_BOUND = 16;  // cycles from a failed access to its error event
  localparam int unsigned FAIL_TAG = 3000;  // every access to a tag from here fails
  localparam int unsigned STALL_BOUND = 3000;  // cycles without a handshake before a hang is called
  localparam int unsigned RESET_QUIET = 40;  // cycles without allocation after the second reset

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  logic              [   TRACKERS-1:0]            trk_ing_free_o;
  logic              [        TRK_W:0]            trk_ing_busy_read_o;
  logic              [        TRK_W:0]            trk_ing_busy_write_o;
  logic              [        TRK_W:0]            trk_ing_busy_maint_o;
  logic                                           ing_trk_alloc_valid_i;
  logic              [      TRK_W-1:0]            ing_trk_alloc_trk_i;
  lgn_trk_attr_t                                  ing_trk_alloc_attr_i;
  logic                                           trk_tp_wake_valid_o;
  logic              [      TRK_W-1:0]            trk_tp_wake_trk_o;
  lgn_tp_op_e                                     trk_tp_wake_op_o;
  lgn_trk_attr_t                                  trk_tp_wake_attr_o;
  logic                                           tp_trk_wake_pop_i;
  logic              [      TRK_W-1:0]            tp_trk_attr_trk_i;
  lgn_trk_attr_t                                  trk_tp_attr_o;
  logic              [      TRK_W-1:0]            tp_trk_repair_trk_i;
  lgn_trk_attr_t                                  trk_tp_repair_attr_o;
  logic                                           tp_trk_cam_valid_i;
  logic              [LINE_ADDR_W-1:0]            tp_trk_cam_line_i;
  logic              [      TRK_W-1:0]            tp_trk_cam_trk_i;
  lgn_cam_rsp_t                                   trk_tp_cam_o;
  logic              [LINE_ADDR_W-1:0]            tp_trk_busy_line_i;
  logic              [   NUM_WAYS-1:0]            trk_tp_busy_ways_o;
  logic              [   NUM_WAYS-1:0][TRK_W-1:0] trk_tp_busy_trk_o;
  logic                                           tp_out_valid_i;
  lgn_tp_out_t                                    tp_out_i;
  logic              [LINE_ADDR_W-1:0]            tp_trk_look_line_t4_i;
  logic              [      TRK_W-1:0]            tp_trk_vic_link_t4_i;
  logic                                           trk_axi_rd_valid_o;
  logic                                           axi_trk_rd_ready_i;
  lgn_mem_rd_t                                    trk_axi_rd_o;
  logic                                           trk_axi_wr_valid_o;
  logic                                           axi_trk_wr_ready_i;
  lgn_mem_wr_t                                    trk_axi_wr_o;
  logic                                           axi_trk_bdone_valid_i;
  lgn_mem_done_t                                  axi_trk_bdone_i;
  logic                                           lbuf_trk_fill_done_valid_i;
  lgn_mem_done_t                                  lbuf_trk_fill_done_i;
  logic                                           lbuf_trk_vic_done_valid_i;
  logic              [      TRK_W-1:0]            lbuf_trk_vic_done_trk_i;
  logic                                           trk_lbuf_rsp_valid_o;
  logic                                           lbuf_trk_rsp_ready_i;
  lgn_lbuf_rsp_req_t                              trk_lbuf_rsp_o;
  logic                                           lbuf_trk_rsp_done_valid_i;
  logic              [      TRK_W-1:0]            lbuf_trk_rsp_done_trk_i;
  logic              [   PARITIES-1:0]            trk_da_req_valid_o;
  logic              [   PARITIES-1:0]            da_trk_req_ready_i;
  lgn_da_req_t       [   PARITIES-1:0]            trk_da_req_o;
  logic                                           trk_tp_withhold_o;
  logic              [  NUM_BANKS-1:0]            da_trk_done_valid_i;
  lgn_da_done_t      [  NUM_BANKS-1:0]            da_trk_done_i;
  logic                                           trk_rsp_valid_o;
  logic                                           rsp_trk_ready_i;
  lgn_slice_rsp_t                                 trk_rsp_o;
  logic                                           trk_mt_out_valid_o;
  lgn_tp_out_t                                    trk_mt_out_o;
  logic              [   TRACKERS-1:0]            trk_mt_wr_pending_o;
  logic              [   TRACKERS-1:0]            trk_mt_alloc_busy_o;
  lgn_err_evt_t                                   trk_err_o;

  lgn_tracker #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .trk_ing_free_o            (trk_ing_free_o),
      .trk_ing_busy_read_o       (trk_ing_busy_read_o),
      .trk_ing_busy_write_o      (trk_ing_busy_write_o),
      .trk_ing_busy_maint_o      (trk_ing_busy_maint_o),
      .ing_trk_alloc_valid_i     (ing_trk_alloc_valid_i),
      .ing_trk_alloc_trk_i       (ing_trk_alloc_trk_i),
      .ing_trk_alloc_attr_i      (ing_trk_alloc_attr_i),
      .trk_tp_wake_valid_o       (trk_tp_wake_valid_o),
      .trk_tp_wake_trk_o         (trk_tp_wake_trk_o),
      .trk_tp_wake_op_o          (trk_tp_wake_op_o),
      .trk_tp_wake_attr_o        (trk_tp_wake_attr_o),
      .tp_trk_wake_pop_i         (tp_trk_wake_pop_i),
      .tp_trk_attr_trk_i         (tp_trk_attr_trk_i),
      .trk_tp_attr_o             (trk_tp_attr_o),
      .tp_trk_repair_trk_i       (tp_trk_repair_trk_i),
      .trk_tp_repair_attr_o      (trk_tp_repair_attr_o),
      .tp_trk_cam_valid_i        (tp_trk_cam_valid_i),
      .tp_trk_cam_line_i         (tp_trk_cam_line_i),
      .tp_trk_cam_trk_i          (tp_trk_cam_trk_i),
      .trk_tp_cam_o              (trk_tp_cam_o),
      .tp_trk_busy_line_i        (tp_trk_busy_line_i),
      .trk_tp_busy_ways_o        (trk_tp_busy_ways_o),
      .trk_tp_busy_trk_o         (trk_tp_busy_trk_o),
      .tp_out_valid_i            (tp_out_valid_i),
      .tp_out_i                  (tp_out_i),
      .tp_trk_look_line_t4_i     (tp_trk_look_line_t4_i),
      .tp_trk_vic_link_t4_i      (tp_trk_vic_link_t4_i),
      .trk_axi_rd_valid_o        (trk_axi_rd_valid_o),
      .axi_trk_rd_ready_i        (axi_trk_rd_ready_i),
      .trk_axi_rd_o              (trk_axi_rd_o),
      .trk_axi_wr_valid_o        (trk_axi_wr_valid_o),
      .axi_trk_wr_ready_i        (axi_trk_wr_ready_i),
      .trk_axi_wr_o              (trk_axi_wr_o),
      .axi_trk_bdone_valid_i     (axi_trk_bdone_valid_i),
      .axi_trk_bdone_i           (axi_trk_bdone_i),
      .lbuf_trk_fill_done_valid_i(lbuf_trk_fill_done_valid_i),
      .lbuf_trk_fill_done_i      (lbuf_trk_fill_done_i),
      .lbuf_trk_vic_done_valid_i (lbuf_trk_vic_done_valid_i),
      .lbuf_trk_vic_done_trk_i   (lbuf_trk_vic_done_trk_i),
      .trk_lbuf_rsp_valid_o      (trk_lbuf_rsp_valid_o),
      .lbuf_trk_rsp_ready_i      (lbuf_trk_rsp_ready_i),
      .trk_lbuf_rsp_o            (trk_lbuf_rsp_o),
      .lbuf_trk_rsp_done_valid_i (lbuf_trk_rsp_done_valid_i),
      .lbuf_trk_rsp_done_trk_i   (lbuf_trk_rsp_done_trk_i),
      .trk_da_req_valid_o        (trk_da_req_valid_o),
      .da_trk_req_ready_i        (da_trk_req_ready_i),
      .trk_da_req_o              (trk_da_req_o),
      .trk_tp_withhold_o         (trk_tp_withhold_o),
      .da_trk_done_valid_i       (da_trk_done_valid_i),
      .da_trk_done_i             (da_trk_done_i),
      .trk_rsp_valid_o           (trk_rsp_valid_o),
      .rsp_trk_ready_i           (rsp_trk_ready_i),
      .trk_rsp_o                 (trk_rsp_o),
      .trk_mt_out_valid_o        (trk_mt_out_valid_o),
      .trk_mt_out_o              (trk_mt_out_o),
      .trk_mt_wr_pending_o       (trk_mt_wr_pending_o),
      .trk_mt_alloc_busy_o       (trk_mt_alloc_busy_o),
      .trk_err_o                 (trk_err_o)
  );

  // RUN STATE
  // Loops over the trackers and ways use these variables as bounds, so that Verilator keeps
  // them as loops. Unrolled, the bench's cycle loop alone is 13 MB of C++.
  int trackers;
  int ways;
  string test_name;
  string run_name;  // name in the test list
  int unsigned seed;
  longint cycle;
  longint budget;
  int unsigned errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 25) $display("FAIL @%0d: %s", cycle, msg);
  endfunction

  logic trace;

  function automatic void note(input string msg);
    if (trace) $display("TRACE @%0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom % limit;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic int unsigned set_of(input logic [LINE_ADDR_W-1:0] line);
    return int'(line & (SETS - 1));
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(input int unsigned tag,
                                                       input int unsigned set);
    return (LINE_ADDR_W'(tag) << SET_BITS) | LINE_ADDR_W'(set);
  endfunction

  `include "tb_tracker_model.svh"
  `include "tb_tracker_env.svh"
  `include "tb_tracker_tests.svh"

  // MAIN LOOP
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tracker_chains";
    run_name = test_name;
    // The bench with fewer trackers runs the same tests under names of its own
    if (test_name.len() > 14 && test_name.substr(0, 13) == "tracker_small_") begin
      test_name = {"tracker_", test_name.substr(14, test_name.len() - 1)};
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    trackers = TRACKERS;
    ways = NUM_WAYS;
    cycle = 0;
    errors = 0;
    budget = 100000;
    model_reset();
    env_reset();
    configure_test(test_name);

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    forever begin
      // Second reset: inputs idle, every tracker and the bench's neighbours emptied
      if (cycle == reset_at) begin
        note("reset");
        for (int t = 0; t < trackers; t++) if (state[t] != ST_FREE) cover_reset_busy++;
        rst_ni = 1'b0;
        model_reset();
        env_clear();
        repeat (3) @(negedge clk_i);
        rst_ni = 1'b1;
        alloc_from = cycle + RESET_QUIET;
      end

      drive_inputs();
      #1;
      decide_outcome();
      #1;
      observe();
      cycle++;
      if (test_finished()) break;
      if (cycle >= budget) begin
        fail($sformatf("cycle budget of %0d cycles ran out", budget));
        dump_state();
        break;
      end
      @(negedge clk_i);
    end

    final_checks();
    print_summary();
    if (errors == 0) $display("PASS %s", run_name);
    else $display("FAIL %s (%0d errors)", run_name, errors);
    $finish;
  end

endmodule
