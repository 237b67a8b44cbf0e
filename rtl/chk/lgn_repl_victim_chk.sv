// Assertions that the registered victim was idle at T3 and, at quota, a line of its own.
// The reset only disables the assertions here, so its synchronous use is intended.
// verilator lint_off SYNCASYNCNET
module lgn_repl_victim_chk
  import lgn_pkg::*;
#(
    parameter int unsigned WAYS = NUM_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          t3_valid_i,
    input logic [PART_W-1:0]             part_t3_i,
    input logic [  WAYS-1:0]             valid_t3_i,
    input logic [  WAYS-1:0][PART_W-1:0] owner_t3_i,
    input logic                          at_quota_t3_i,
    input logic [  WAYS-1:0]             busy_t3_i,
    input logic [  WAYS-1:0]             eligible_t4_o,
    input logic [  WAYS-1:0]             victim_t4_o
);

  // The T3 facts that the registered choice was made from
  logic [WAYS-1:0] own_q;
  logic [WAYS-1:0] busy_q;
  logic            at_quota_q;

  always_ff @(posedge clk_i) begin
    if (t3_valid_i) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        own_q[way] <= valid_t3_i[way] && owner_t3_i[way] == part_t3_i;
      end
      at_quota_q <= at_quota_t3_i;
      busy_q     <= busy_t3_i;
    end
  end

  a_victim_idle_at_t3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      t3_valid_i
  ) |-> (victim_t4_o & busy_q) == '0);

  a_at_quota_own_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      t3_valid_i
  ) && at_quota_q |-> (eligible_t4_o & ~own_q) == '0);

endmodule

bind lgn_repl_victim lgn_repl_victim_chk #(
    .WAYS(WAYS)
) u_lgn_repl_victim_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .t3_valid_i   (t3_valid_i),
    .part_t3_i    (part_t3_i),
    .valid_t3_i   (valid_t3_i),
    .owner_t3_i   (owner_t3_i),
    .at_quota_t3_i(at_quota_t3_i),
    .busy_t3_i    (busy_t3_i),
    .eligible_t4_o(eligible_t4_o),
    .victim_t4_o  (victim_t4_o)
);
