// Assertions of one data array bank.
module lgn_data_bank_chk
  import lgn_pkg::*;
#(
    parameter int unsigned ROW_W = 14
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   array_bank_push_i,
    input logic                   queue_ready,
    input logic                   array_bank_wdata_valid_i,
    input logic                   wdata_ready,
    input logic                   hit_push,
    input logic                   hit_ready,
    input logic                   vic_push,
    input logic                   vic_ready,
    input logic                   err_push,
    input logic                   err_ready,
    input logic                   issue,
    input logic                   c_port,
    input lgn_da_op_e             head_op,
    input logic       [ROW_W-1:0] head_row,
    input logic                   b_read,
    input logic       [ROW_W-1:0] b_row,
    input logic                   ram_req,
    input logic                   ram_we
);
  // QUEUES NEVER OVERFLOW
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_bank_push_i |-> queue_ready);

  a_wdata_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_bank_wdata_valid_i |-> wdata_ready);

  a_hit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_push |-> hit_ready);

  a_vic_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_push |-> vic_ready);

  a_err_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_push |-> err_ready);

  // PORT AND HAZARDS
  a_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && c_port));

  a_fill_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && head_op == DA_WR_FILL |-> !(b_read && b_row == head_row));

  a_write_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we |-> ram_req);

  a_ram_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({ram_req, ram_we}));

endmodule

bind lgn_data_bank lgn_data_bank_chk #(
    .ROW_W(ROW_W)
) u_lgn_data_bank_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .array_bank_push_i       (array_bank_push_i),
    .queue_ready             (queue_ready),
    .array_bank_wdata_valid_i(array_bank_wdata_valid_i),
    .wdata_ready             (wdata_ready),
    .hit_push                (hit_push),
    .hit_ready               (hit_ready),
    .vic_push                (vic_push),
    .vic_ready               (vic_ready),
    .err_push                (err_push),
    .err_ready               (err_ready),
    .issue                   (issue),
    .c_port                  (c_port),
    .head_op                 (head.op),
    .head_row                (head.row),
    .b_read                  (b_read),
    .b_row                   (b_q.row),
    .ram_req                 (ram_req),
    .ram_we                  (ram_we)
);
