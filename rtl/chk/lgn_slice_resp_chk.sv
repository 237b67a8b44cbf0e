// Assertions on the slice response queues and their reservation accounting.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_resp_chk
  import lgn_pkg::*;
#(
    parameter  int unsigned DEPTH   = 10,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                           da_rsp_valid_i,
    input lgn_slice_rsp_t                 da_rsp_i,
    input logic                           lbuf_rsp_valid_i,
    input logic                           rsp_lbuf_ready_o,
    input lgn_slice_rsp_t                 lbuf_rsp_i,
    input logic                           trk_rsp_valid_i,
    input logic                           rsp_trk_ready_o,
    input lgn_slice_rsp_t                 trk_rsp_i,
    input logic                           ing_rsp_valid_i,
    input logic                           rsp_ing_ready_o,
    input lgn_slice_rsp_t                 ing_rsp_i,
    input logic                           tp_rsp_rsv_valid_i,
    input logic           [   PORT_W-1:0] tp_rsp_rsv_port_i,
    input logic                           tp_rsp_rel_valid_i,
    input logic           [   PORT_W-1:0] tp_rsp_rel_port_i,
    input logic           [          1:0] tp_rsp_rel_count_i,
    input logic           [NUM_PORTS-1:0] rsp_tp_can_rsv_o,
    input logic           [NUM_PORTS-1:0] rsp_dist_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0] rsp_dist_o,
    input logic           [NUM_PORTS-1:0] dist_rsp_pop_i,

    // INTERNAL STATE
    input logic [NUM_PORTS-1:0][COUNT_W-1:0] count_q,
    input logic [NUM_PORTS-1:0][COUNT_W-1:0] reserved_q,
    input logic [NUM_PORTS-1:0] write_one,
    input logic [NUM_PORTS-1:0] write_two,
    input logic hold_valid_q,
    input lgn_slice_rsp_t hold_q,
    input logic rel_valid_q,
    input logic [PORT_W-1:0] rel_port_q,
    input logic [1:0] rel_count_q
);

  localparam int unsigned CALC_W = COUNT_W + 3;

  logic [NUM_PORTS-1:0] pop_open_q;
  logic [NUM_PORTS-1:0][RID_W-1:0] pop_rid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_open_q <= '0;
      pop_rid_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (dist_rsp_pop_i[port]) begin
          pop_open_q[port] <= !rsp_dist_o[port].last;
          pop_rid_q[port]  <= rsp_dist_o[port].rid;
        end
      end
    end
  end

  // SOURCE HANDSHAKES
  a_lbuf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_rsp_valid_i && !rsp_lbuf_ready_o |=> lbuf_rsp_valid_i && $stable(
      lbuf_rsp_i
  ));

  a_trk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rsp_valid_i && !rsp_trk_ready_o |=> trk_rsp_valid_i && $stable(
      trk_rsp_i
  ));

  a_ing_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_rsp_valid_i && !rsp_ing_ready_o |=> ing_rsp_valid_i && $stable(
      ing_rsp_i
  ));

  // The second beat of a held line buffer response belongs to the same port.
  a_lbuf_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q && lbuf_rsp_valid_i |-> lbuf_rsp_i.rsp.last && lbuf_rsp_i.port == hold_q.port);

  a_trk_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_rsp_valid_i |-> trk_rsp_i.rsp.last);

  a_ing_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_rsp_valid_i |-> ing_rsp_i.rsp.last);

  // RESERVATIONS
  a_rsv_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tp_rsp_rsv_valid_i |-> rsp_tp_can_rsv_o[tp_rsp_rsv_port_i]);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic rsv_here;
    logic rel_here;
    logic da_here;
    logic [CALC_W-1:0] have;
    logic [CALC_W-1:0] take;

    assign rsv_here = tp_rsp_rsv_valid_i && tp_rsp_rsv_port_i == PORT_W'(port);
    assign rel_here = rel_valid_q && rel_port_q == PORT_W'(port);
    assign da_here = da_rsp_valid_i && da_rsp_i.port == PORT_W'(port);
    assign have = CALC_W'(reserved_q[port]) + (rsv_here ? CALC_W'(2) : '0);
    assign take = CALC_W'(da_here) + (rel_here ? CALC_W'(rel_count_q) : '0);

    // Every data array beat and every release is covered by a reservation.
    a_rsv_covered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take <= have);

    // A port offered for a reservation has room for it on top of what it holds.
    a_can_rsv_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_tp_can_rsv_o[port] |->
        CALC_W'(count_q[port]) + CALC_W'(reserved_q[port]) + CALC_W'(2) <= CALC_W'(DEPTH));

    a_occupancy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CALC_W'(count_q[port]) + CALC_W'(reserved_q[port]) <= CALC_W'(DEPTH));

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CALC_W'(count_q[port]) + CALC_W'(write_one[port]) + CALC_W'({write_two[port], 1'b0}) <=
        CALC_W'(DEPTH) + CALC_W'(dist_rsp_pop_i[port] && count_q[port] != '0));

    // QUEUE HEAD
    a_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_rsp_pop_i[port] |-> rsp_dist_valid_o[port]);

    a_head_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_dist_valid_o[port] && !dist_rsp_pop_i[port] |=>
        rsp_dist_valid_o[port] && $stable(
        rsp_dist_o[port]
    ));

    // The beats of one response leave the queue back to back.
    a_head_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_open_q[port] && rsp_dist_valid_o[port] |->
        rsp_dist_o[port].rtype == RSP_DATA && rsp_dist_o[port].rid == pop_rid_q[port]);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice_resp lgn_slice_resp_chk #(
    .DEPTH(DEPTH)
) u_lgn_slice_resp_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .da_rsp_valid_i    (da_rsp_valid_i),
    .da_rsp_i          (da_rsp_i),
    .lbuf_rsp_valid_i  (lbuf_rsp_valid_i),
    .rsp_lbuf_ready_o  (rsp_lbuf_ready_o),
    .lbuf_rsp_i        (lbuf_rsp_i),
    .trk_rsp_valid_i   (trk_rsp_valid_i),
    .rsp_trk_ready_o   (rsp_trk_ready_o),
    .trk_rsp_i         (trk_rsp_i),
    .ing_rsp_valid_i   (ing_rsp_valid_i),
    .rsp_ing_ready_o   (rsp_ing_ready_o),
    .ing_rsp_i         (ing_rsp_i),
    .tp_rsp_rsv_valid_i(tp_rsp_rsv_valid_i),
    .tp_rsp_rsv_port_i (tp_rsp_rsv_port_i),
    .tp_rsp_rel_valid_i(tp_rsp_rel_valid_i),
    .tp_rsp_rel_port_i (tp_rsp_rel_port_i),
    .tp_rsp_rel_count_i(tp_rsp_rel_count_i),
    .rsp_tp_can_rsv_o  (rsp_tp_can_rsv_o),
    .rsp_dist_valid_o  (rsp_dist_valid_o),
    .rsp_dist_o        (rsp_dist_o),
    .dist_rsp_pop_i    (dist_rsp_pop_i),
    .count_q           (count_q),
    .reserved_q        (reserved_q),
    .write_one         (write_one),
    .write_two         (write_two),
    .hold_valid_q      (hold_valid_q),
    .hold_q            (hold_q),
    .rel_valid_q       (rel_valid_q),
    .rel_port_q        (rel_port_q),
    .rel_count_q       (rel_count_q)
);
