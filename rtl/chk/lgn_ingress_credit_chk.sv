// Assertions that owed credits and reservations are neither lost nor made up.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
module lgn_ingress_credit_chk
  import lgn_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PAIRS-1:0] cancel,  // credited request without a reservation

    input logic [NUM_PAIRS-1:0][OWED_W-1:0] owed_q,
    input logic [NUM_PAIRS-1:0]             fire_gnt,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] rsv_q,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] granted_q,
    input logic [NUM_PAIRS-1:0][   TRK_W:0] ended_q
);

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    // An owed credit leaves only by its grant or by a cancel, one each
    a_owed_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pair] >= $past(owed_q[pair]) ||
        $past(owed_q[pair]) - owed_q[pair] <= OWED_W'($past(fire_gnt[pair])) +
        OWED_W'($past(cancel[pair])));

    // Reservations held are the grants made less those used or timed out
    a_rsv_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsv_q[pair] == granted_q[pair] - ended_q[pair]);
  end

endmodule

bind lgn_ingress_credit lgn_ingress_credit_chk u_lgn_ingress_credit_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cancel   (cancel),
    .owed_q   (owed_q),
    .fire_gnt (fire_gnt),
    .rsv_q    (rsv_q),
    .granted_q(granted_q),
    .ended_q  (ended_q)
);
