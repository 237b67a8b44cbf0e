// Assertions that owed credits and reservations are neither lost nor made up, that grants
// come first and that reservations are claimed and time out by the interface's count.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
module lgn_ingress_credit_chk
  import lgn_pkg::*;
#(
    parameter int unsigned NUM_PAIRS     = NUM_PORTS * NUM_CLASSES,
    parameter int unsigned NUM_POOLS     = 3,
    parameter int unsigned NUM_SLOTS     = NUM_TRK,
    parameter int unsigned SPARE_W       = TRK_W + 4,
    parameter int unsigned CLAIM_DEPTH   = DIST_PORT_DEPTH + 1,
    parameter int unsigned CLAIM_COUNT_W = $clog2(CLAIM_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PAIRS-1:0] cancel,  // credited request without a reservation

    input logic [NUM_PAIRS-1:0][OWED_W-1:0] owed_q,
    input logic [NUM_PAIRS-1:0]             fire_gnt,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] rsv_q,

    // POOL VIEW
    input logic                          fire,
    input logic                          slot_free_any,
    input logic        [NUM_CLASSES-1:0] owed_any_o,
    input logic        [NUM_CLASSES-1:0] admit_ok_o,
    input logic                          maint_ok_o,
    input logic        [  NUM_POOLS-1:0] step_ok,
    input logic signed [    SPARE_W-1:0] spare         [NUM_POOLS],
    input logic        [NUM_CLASSES-1:0] class_eligible,

    // CLAIMS AND TIMEOUTS
    input logic [        NUM_PAIRS-1:0]                        ing_dist_grant_o,
    input logic [        NUM_PAIRS-1:0]                        pulse_q,
    input logic [        NUM_PAIRS-1:0]                        claim,
    input logic [        NUM_PAIRS-1:0]                        take,
    input logic [        NUM_PAIRS-1:0]                        expire,
    input logic [        NUM_PAIRS-1:0]                        claim_pop,
    input logic [        NUM_PAIRS-1:0][              TRK_W:0] open_q,
    input logic [        NUM_PAIRS-1:0][      CLAIM_DEPTH-1:0] claim_result_q,
    input logic [        NUM_PAIRS-1:0][    CLAIM_COUNT_W-1:0] claim_count_q,
    input logic                                                req_valid_i,
    input logic                                                req_credited_i,
    input logic [$clog2(NUM_PAIRS)-1:0]                        use_pair,
    input logic [        NUM_SLOTS-1:0]                        slot_valid_q,
    input logic [        NUM_SLOTS-1:0][$clog2(NUM_PAIRS)-1:0] slot_pair_q,
    input logic [        NUM_SLOTS-1:0]                        slot_match,
    input logic                                                due_valid_q,
    input logic [        NUM_SLOTS-1:0]                        due_slot_q
);

  localparam int unsigned POOL_MAINT = 2;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned COUNT_W = TRK_W + 2;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    // An owed credit leaves only by its grant or by a cancel, one each
    a_owed_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[pair] >= $past(
        owed_q[pair]
    ) || $past(
        owed_q[pair]
    ) - owed_q[pair] <= OWED_W'($past(
        fire_gnt[pair]
    )) + OWED_W'($past(
        cancel[pair]
    )));
  end

  // The pools are READ, WRITE and maintenance, the first two in class order.
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    // A class with credits owed is granted in every cycle that its view shows a tracker
    a_grant_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_any_o[cls] && step_ok[cls] && slot_free_any |-> class_eligible[cls]);

    // Admission of a class sees no tracker that its grant would not see
    a_admit_after_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) admit_ok_o[cls] |-> step_ok[cls]);
  end

  a_maint_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_ok_o |-> step_ok[POOL_MAINT]);

  // The view is never above the counts of its own cycle, which hold the allocations and
  // reservations of the cycle before and only lose trackers that ended since.
  for (genvar pool = 0; pool < NUM_POOLS; pool++) begin : g_pool
    a_view_safe :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) && step_ok[pool] |-> spare[pool] >= 1);
  end

  // RESERVATION STAGES
  // A reservation is on its way to the port for two cycles, then claimable, then claimed
  // and waiting for its request. Only the first two stages hold a slot.
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] claimed_waiting;
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] slots_held;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      claimed_waiting[pair] = '0;
      for (int entry = 0; entry < CLAIM_DEPTH; entry++) begin
        if (CLAIM_COUNT_W'(entry) < claim_count_q[pair]) begin
          claimed_waiting[pair] += COUNT_W'(claim_result_q[pair][entry]);
        end
      end
      slots_held[pair] = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_valid_q[slot] && (slot_pair_q[slot] == PAIR_W'(pair))) begin
          slots_held[pair] += COUNT_W'(1);
        end
      end
    end
  end

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_stage
    a_rsv_stages :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        COUNT_W'(rsv_q[pair]) == COUNT_W'(ing_dist_grant_o[pair]) + COUNT_W'(pulse_q[pair]) +
        COUNT_W'(open_q[pair]) + claimed_waiting[pair]);

    a_slots_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slots_held[pair] == COUNT_W'(ing_dist_grant_o[pair]) + COUNT_W'(pulse_q[pair]) +
        COUNT_W'(open_q[pair]));

    // Every credited request was claimed at its handshake, and the queue never fills
    a_claim_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claim[pair] |-> claim_count_q[pair] - CLAIM_COUNT_W'(claim_pop[pair]) <
        CLAIM_COUNT_W'(CLAIM_DEPTH));
  end

  a_claim_before_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_credited_i |-> claim_count_q[use_pair] != '0);

  a_due_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_match));

  a_due_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_valid_q |-> $onehot(
      due_slot_q
  ) && (due_slot_q & ~slot_valid_q) == '0);

  // TIME-OUT REFERENCE
  // The pulse cycles of each pair's unclaimed reservations, oldest first. A claim in cycle
  // C stands for a handshake in C - 1, which keeps a reservation whose pulse came 0 to
  // RSV_TIMEOUT - 1 cycles before it. A reservation that no such claim took is due when
  // the first later claim could no longer take it.
  localparam int unsigned REF_DEPTH = NUM_TRK;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);

  longint                 cycle_q;
  longint                 ref_pulse_q[NUM_PAIRS] [REF_DEPTH];
  logic   [    REF_W-1:0] ref_head_q [NUM_PAIRS];
  logic   [      REF_W:0] ref_count_q[NUM_PAIRS];
  longint                 ref_first  [NUM_PAIRS];
  longint                 ref_second [NUM_PAIRS];
  logic   [NUM_PAIRS-1:0] ref_expire;
  logic   [NUM_PAIRS-1:0] ref_take;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      ref_first[pair] = ref_pulse_q[pair][ref_head_q[pair]];
      ref_second[pair] = ref_pulse_q[pair][REF_W'(ref_head_q[pair]+1'b1)];
      ref_expire[pair] = (ref_count_q[pair] != '0) &&
          (cycle_q - 1 - ref_first[pair] >= longint'(RSV_TIMEOUT));
      ref_take[pair] = claim[pair] && (ref_expire[pair] ?
          (ref_count_q[pair] >= 2) && (cycle_q - 1 >= ref_second[pair]) :
          (ref_count_q[pair] != '0) && (cycle_q - 1 >= ref_first[pair]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        ref_head_q[pair]  <= '0;
        ref_count_q[pair] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        logic [REF_W:0] gone;
        gone = (REF_W + 1)'(ref_expire[pair]) + (REF_W + 1)'(ref_take[pair]);
        if (ing_dist_grant_o[pair]) begin
          ref_pulse_q[pair][REF_W'(ref_head_q[pair]+ref_count_q[pair][REF_W-1:0])] <= cycle_q + 1;
        end
        ref_head_q[pair]  <= ref_head_q[pair] + REF_W'(gone);
        ref_count_q[pair] <= ref_count_q[pair] - gone + (REF_W + 1)'(ing_dist_grant_o[pair]);
      end
    end
  end

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_ref
    // A claim takes a reservation exactly when the count allows it
    a_claim_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claim[pair] |->
        take[pair] == ref_take[pair]);

    // A reservation times out exactly when it was not claimed in time
    a_timeout_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) expire[pair] == ref_expire[pair]);
  end

endmodule

bind lgn_ingress_credit lgn_ingress_credit_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lgn_ingress_credit_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cancel          (cancel),
    .owed_q          (owed_q),
    .fire_gnt        (fire_gnt),
    .rsv_q           (rsv_q),
    .fire            (fire),
    .slot_free_any   (slot_free_any),
    .owed_any_o      (owed_any_o),
    .admit_ok_o      (admit_ok_o),
    .maint_ok_o      (maint_ok_o),
    .step_ok         (step_ok),
    .spare           (spare),
    .class_eligible  (class_eligible),
    .ing_dist_grant_o(ing_dist_grant_o),
    .pulse_q         (pulse_q),
    .claim           (claim),
    .take            (take),
    .expire          (expire),
    .claim_pop       (claim_pop),
    .open_q          (open_q),
    .claim_result_q  (claim_result_q),
    .claim_count_q   (claim_count_q),
    .req_valid_i     (req_valid_i),
    .req_credited_i  (req_credited_i),
    .use_pair        (use_pair),
    .slot_valid_q    (slot_valid_q),
    .slot_pair_q     (slot_pair_q),
    .slot_match      (slot_match),
    .due_valid_q     (due_valid_q),
    .due_slot_q      (due_slot_q)
);
