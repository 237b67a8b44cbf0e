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
    input logic              free_any_i,

    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_i
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned SUM_W = TRK_W + 5;
  localparam int unsigned POOL_MAINT = 2;
  localparam int unsigned RSV_W = TRK_W + 1;
  localparam int unsigned CLAIM_DEPTH = DIST_PORT_DEPTH + 1;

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
      .free_any_i          (free_any_i),
      .claim_i             (claim_i),
      .owed_sat_o          (owed_sat),
      .rsv_claimed_o       (rsv_avail),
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

  // CLAIMS
  // The distributor holds at most CLAIM_DEPTH credited headers of a port between their
  // claims and the ingress, so no claim finds its queue full.
  always_comb begin
    if (rst_ni) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        assume (!u_credit.claim[pair] ||
                u_credit.claim_count_q[pair] - u_credit.claim_pop[pair] < CLAIM_DEPTH);
      end
    end
  end

  // Reservations whose claims succeeded and whose requests have not arrived
  logic [NUM_PAIRS-1:0][RSV_W-1:0] claimed_waiting;
  logic [NUM_PAIRS-1:0][RSV_W-1:0] slots_held;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      claimed_waiting[pair] = '0;
      for (int entry = 0; entry < CLAIM_DEPTH; entry++) begin
        if (entry < u_credit.claim_count_q[pair]) begin
          claimed_waiting[pair] += RSV_W'(u_credit.claim_result_q[pair][entry]);
        end
      end
      slots_held[pair] = '0;
      for (int slot = 0; slot < NUM_TRK; slot++) begin
        if (u_credit.slot_valid_q[slot] && u_credit.slot_pair_q[slot] == PAIR_W'(pair)) begin
          slots_held[pair] += RSV_W'(1);
        end
      end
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
        // Reservations held are those on their way to the port, the claimable ones and
        // the claimed ones whose requests have not arrived
        assert (u_credit.rsv_q[pair] == u_credit.ing_dist_grant_o[pair/NUM_CLASSES][pair%NUM_CLASSES]
                + u_credit.pulse_q[pair] + u_credit.open_q[pair] + claimed_waiting[pair]);
        assert (u_credit.claim_count_q[pair] <= CLAIM_DEPTH);
`endif
`ifdef LGN_FV_BOUNDED
        // A grant holds a reservation, a reservation is used only when one is held, and
        // every slot is a reservation on its way or claimable. These need the slots'
        // agreement with the counts, which no induction here states, so they are checked
        // to a bounded depth.
        assert (!grant[pair/NUM_CLASSES][pair%NUM_CLASSES] || u_credit.rsv_q[pair] != '0);
        assert (!u_credit.consume[pair] || u_credit.rsv_q[pair] != '0);
        assert (slots_held[pair] == u_credit.ing_dist_grant_o[pair/NUM_CLASSES][pair%NUM_CLASSES]
                + u_credit.pulse_q[pair] + u_credit.open_q[pair]);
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
      // At most one slot falls due in a cycle, and the due slot is held
      assert ((u_credit.slot_match & (u_credit.slot_match - 1'b1)) == '0);
      assert (!u_credit.due_valid_q || (u_credit.due_slot_q & ~u_credit.slot_valid_q) == '0);
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        // Each class total is the sum of its ports' reservations. The induction did not
        // close within the time limit, so this too is checked to a bounded depth.
        assert (rsv_sum[cls] == SUM_W'(u_credit.rsv_total_q[cls]));
      end
`endif
    end
  end

endmodule
