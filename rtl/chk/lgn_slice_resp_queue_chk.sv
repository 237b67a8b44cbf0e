// Assertions on one slice response queue and its reservation accounting.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_resp_queue_chk
  import lgn_pkg::*;
#(
    parameter  int unsigned DEPTH   = 10,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic           write_one_i,
    input logic           write_two_i,
    input logic           write_da_i,
    input logic           room_one_o,
    input logic           room_two_o,
    input logic           rsv_i,
    input logic           rel_i,
    input logic     [1:0] rel_count_i,
    input logic           rsp_tp_can_rsv_o,
    input logic           rsp_dist_valid_o,
    input lgn_rsp_t       rsp_dist_o,
    input logic           dist_rsp_pop_i,

    // INTERNAL STATE
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] reserved_q
);

  localparam int unsigned CALC_W = COUNT_W + 3;

  logic pop_open_q;
  logic [RID_W-1:0] pop_rid_q;
  logic [CALC_W-1:0] have;
  logic [CALC_W-1:0] take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_open_q <= 1'b0;
      pop_rid_q  <= '0;
    end else if (dist_rsp_pop_i) begin
      pop_open_q <= !rsp_dist_o.last;
      pop_rid_q  <= rsp_dist_o.rid;
    end
  end

  // WRITES
  a_write_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_one_i && write_two_i));

  a_da_write_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_da_i |-> write_one_i);

  // Only data array beats may take reserved entries.
  a_write_one_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_one_i && !write_da_i |-> room_one_o);

  a_write_two_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_two_i |-> room_two_o);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      CALC_W'(count_q) + CALC_W'(write_one_i) + CALC_W'({write_two_i, 1'b0}) <=
      CALC_W'(DEPTH) + CALC_W'(dist_rsp_pop_i && count_q != '0));

  // RESERVATIONS
  assign have = CALC_W'(reserved_q) + (rsv_i ? CALC_W'(2) : '0);
  assign take = CALC_W'(write_da_i) + (rel_i ? CALC_W'(rel_count_i) : '0);

  a_rsv_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_i |-> rsp_tp_can_rsv_o);

  // Every data array beat and every release is covered by a reservation.
  a_rsv_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take <= have);

  // A queue offered for a reservation has room for it on top of what it holds.
  a_can_rsv_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_tp_can_rsv_o |-> CALC_W'(count_q) + CALC_W'(reserved_q) + CALC_W'(2) <= CALC_W'(DEPTH));

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      CALC_W'(count_q) + CALC_W'(reserved_q) <= CALC_W'(DEPTH));

  // QUEUE HEAD
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_rsp_pop_i |-> rsp_dist_valid_o);

  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_dist_valid_o && !dist_rsp_pop_i |=> rsp_dist_valid_o && $stable(
      rsp_dist_o
  ));

  // The beats of one response leave the queue back to back.
  a_head_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_open_q && rsp_dist_valid_o |->
      rsp_dist_o.rtype == RSP_DATA && rsp_dist_o.rid == pop_rid_q);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice_resp_queue lgn_slice_resp_queue_chk #(
    .DEPTH(DEPTH)
) u_lgn_slice_resp_queue_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .write_one_i     (write_one_i),
    .write_two_i     (write_two_i),
    .write_da_i      (write_da_i),
    .room_one_o      (room_one_o),
    .room_two_o      (room_two_o),
    .rsv_i           (rsv_i),
    .rel_i           (rel_i),
    .rel_count_i     (rel_count_i),
    .rsp_tp_can_rsv_o(rsp_tp_can_rsv_o),
    .rsp_dist_valid_o(rsp_dist_valid_o),
    .rsp_dist_o      (rsp_dist_o),
    .dist_rsp_pop_i  (dist_rsp_pop_i),
    .count_q         (count_q),
    .reserved_q      (reserved_q)
);
