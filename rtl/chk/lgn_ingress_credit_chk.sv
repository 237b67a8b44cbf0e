// Assertions that owed credits and reservations are neither lost nor made up, and that
// grants come first.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
module lgn_ingress_credit_chk
  import lgn_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES,
    parameter int unsigned NUM_POOLS = 3,
    parameter int unsigned SPARE_W   = TRK_W + 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PAIRS-1:0] cancel,  // credited request without a reservation

    input logic [NUM_PAIRS-1:0][OWED_W-1:0] owed_q,
    input logic [NUM_PAIRS-1:0]             fire_gnt,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] rsv_q,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] granted_q,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] ended_q,

    // POOL VIEW
    input logic                          fire,
    input logic                          slot_free_any,
    input logic        [NUM_CLASSES-1:0] owed_any_o,
    input logic        [NUM_CLASSES-1:0] admit_ok_o,
    input logic                          maint_ok_o,
    input logic        [  NUM_POOLS-1:0] step_ok,
    input logic signed [    SPARE_W-1:0] spare         [NUM_POOLS],
    input logic        [NUM_CLASSES-1:0] class_eligible
);

  localparam int unsigned POOL_MAINT = 2;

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

    // Reservations held are the grants made less those used or timed out
    a_rsv_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsv_q[pair] == granted_q[pair] - ended_q[pair]);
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

endmodule

bind lgn_ingress_credit lgn_ingress_credit_chk u_lgn_ingress_credit_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cancel        (cancel),
    .owed_q        (owed_q),
    .fire_gnt      (fire_gnt),
    .rsv_q         (rsv_q),
    .granted_q     (granted_q),
    .ended_q       (ended_q),
    .fire          (fire),
    .slot_free_any (slot_free_any),
    .owed_any_o    (owed_any_o),
    .admit_ok_o    (admit_ok_o),
    .maint_ok_o    (maint_ok_o),
    .step_ok       (step_ok),
    .spare         (spare),
    .class_eligible(class_eligible)
);
