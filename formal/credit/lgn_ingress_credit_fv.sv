// Credit state of one slice with free tracker counts and free request outcomes.
module lgn_ingress_credit_fv
  import lgn_pkg::*;
(
    input logic clk_i,

    input logic [   TRK_W:0] trk_ing_busy_read_i,
    input logic [   TRK_W:0] trk_ing_busy_write_i,
    input logic [   TRK_W:0] trk_ing_busy_maint_i,
    input logic              alloc_valid_i,
    input logic              alloc_pool_i,
    input logic              alloc_maint_i,
    input logic              alloc_cls_i,
    input logic              req_valid_i,
    input logic [PORT_W-1:0] req_port_i,
    input logic              req_cls_i,
    input logic              req_credited_i,
    input logic              req_legal_i,
    input logic              req_err_i,
    input logic              free_any_i
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned SUM_W = TRK_W + 5;
  localparam int unsigned POOL_MAINT = 2;

  // RESET
  // One cycle of reset at the start, then none.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // UNIT
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] owed_sat;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] rsv_avail;
  logic [NUM_CLASSES-1:0]                  owed_any;
  logic [NUM_CLASSES-1:0]                  admit_ok;
  logic                                    maint_ok;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] grant;
  logic                                    timeout_valid;
  logic [     PORT_W-1:0]                  timeout_port;
  logic                                    timeout_cls;

  lgn_ingress_credit u_credit (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_ing_busy_read_i (trk_ing_busy_read_i),
      .trk_ing_busy_write_i(trk_ing_busy_write_i),
      .trk_ing_busy_maint_i(trk_ing_busy_maint_i),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_pool_i        (alloc_pool_i),
      .alloc_maint_i       (alloc_maint_i),
      .alloc_cls_i         (alloc_cls_i),
      .req_valid_i         (req_valid_i),
      .req_port_i          (req_port_i),
      .req_cls_i           (req_cls_i),
      .req_credited_i      (req_credited_i),
      .req_legal_i         (req_legal_i),
      .req_err_i           (req_err_i),
      .free_any_i          (free_any_i),
      .owed_sat_o          (owed_sat),
      .rsv_avail_o         (rsv_avail),
      .owed_any_o          (owed_any),
      .admit_ok_o          (admit_ok),
      .maint_ok_o          (maint_ok),
      .ing_dist_grant_o    (grant),
      .timeout_valid_o     (timeout_valid),
      .timeout_port_o      (timeout_port),
      .timeout_cls_o       (timeout_cls)
  );

  // PAST VALUES
  logic [NUM_PAIRS-1:0][OWED_W-1:0] past_owed_q;
  logic [NUM_PAIRS-1:0]             past_grant_q;
  logic [NUM_PAIRS-1:0]             past_cancel_q;
  logic                             past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      past_owed_q[pair] <= u_credit.owed_q[pair];
      past_grant_q[pair] <= u_credit.fire_gnt[pair];
      past_cancel_q[pair] <= req_valid_i && req_credited_i && !rsv_avail[req_port_i][req_cls_i]
                             && {req_port_i, req_cls_i} == PAIR_W'(pair);
    end
  end

  // PROPERTIES
  logic [NUM_CLASSES-1:0][SUM_W-1:0] rsv_sum;

  always_comb begin
    rsv_sum = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      rsv_sum[pair%NUM_CLASSES] = rsv_sum[pair%NUM_CLASSES] + SUM_W'(u_credit.rsv_q[pair]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
`ifdef LGN_FV_OWED
        // Owed credits saturate at their maximum
        assert (u_credit.owed_q[pair] <= OWED_W'(OWED_MAX));
        // A grant goes only to a pair that is owed a credit
        assert (!u_credit.fire_gnt[pair] || u_credit.owed_q[pair] != '0);
        // An owed credit leaves only by its grant or by a cancel, one each
        if (past_valid_q) begin
          assert (u_credit.owed_q[pair] >= past_owed_q[pair]
                  || past_owed_q[pair] - u_credit.owed_q[pair]
                     <= OWED_W'(past_grant_q[pair]) + OWED_W'(past_cancel_q[pair]));
        end
`endif
`ifdef LGN_FV_RESERVE
        // A reservation is used only when one is held
        assert (!u_credit.consume[pair] || u_credit.rsv_q[pair] != '0);
        // Reservations held are the grants made less those used or timed out
        assert (u_credit.rsv_q[pair] == u_credit.granted_q[pair] - u_credit.ended_q[pair]);
`endif
`ifdef LGN_FV_BOUNDED
        // A grant holds a reservation. This needs the slots' agreement with the counts,
        // which no induction here states, so it is checked to a bounded depth.
        assert (!grant[pair/NUM_CLASSES][pair%NUM_CLASSES] || u_credit.rsv_q[pair] != '0);
`endif
      end
`ifdef LGN_FV_OWED
      // Grants come first, and admission sees no tracker that the grant does not
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        assert (!(owed_any[cls] && u_credit.step_ok[cls] && u_credit.slot_free_any)
                || u_credit.class_eligible[cls]);
        assert (!admit_ok[cls] || u_credit.step_ok[cls]);
      end
      assert (!maint_ok || u_credit.step_ok[POOL_MAINT]);
`endif
`ifdef LGN_FV_BOUNDED
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        // Each class total is the sum of its ports' reservations. The induction did not
        // close within the time limit, so this too is checked to a bounded depth.
        assert (rsv_sum[cls] == SUM_W'(u_credit.rsv_total_q[cls]));
      end
`endif
    end
  end

endmodule
