// Assertions on one slice response queue and its reservation accounting.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_resp_queue_chk
  import lgn_pkg::*;
#(
    parameter  int unsigned DEPTH       = 10,
    parameter  int unsigned NUM_SOURCES = 2,
    parameter  int unsigned WAIT_GRACE  = 16,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                       write_one_i,
    input logic                       write_two_i,
    input logic                       write_da_i,
    input logic                       room_one_o,
    input logic                       room_two_o,
    input logic                       rsv_i,
    input logic                       rel_i,
    input logic     [            1:0] rel_count_i,
    input logic                       rsp_tp_can_rsv_o,
    input logic                       rsp_dist_valid_o,
    input lgn_rsp_t                   rsp_dist_o,
    input logic                       dist_rsp_pop_i,
    input logic     [NUM_SOURCES-1:0] src_wait_i,

    // INTERNAL STATE
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] reserved_q,
    input logic               rsv_withheld,
    input logic               rsv_hit_turn,
    input logic               src_waited
);

  localparam int unsigned CALC_W = COUNT_W + 3;

  // A withhold adds no entry, so at most the DEPTH entries in use when it began can pop
  // before its write. A waiting source withholds after WAIT_GRACE cycles, and then sees at
  // most DEPTH entries in use pop, and for each other source one reservation of two
  // entries, one write of two entries and one cycle in which it writes into an empty queue.
  localparam int unsigned WITHHOLD_LIMIT = DEPTH;
  localparam int unsigned WAIT_LIMIT = WAIT_GRACE + DEPTH + 5 * (NUM_SOURCES - 1);
  localparam int unsigned LIMIT_W = $clog2(WAIT_LIMIT + 2);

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

  // WITHHOLD STATES
  logic src_write;
  logic src_waiting;

  assign src_write   = (write_one_i || write_two_i) && !write_da_i;
  assign src_waiting = src_wait_i != '0;

  a_withheld_no_rsv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_withheld |-> !rsp_tp_can_rsv_o);

  a_states_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsv_withheld && rsv_hit_turn));

  a_wait_withholds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_waited && !rsv_hit_turn && !(rsv_withheld && src_write) |=> rsv_withheld);

  a_grace_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_waiting [* WAIT_GRACE] |-> src_waited);

  a_write_gives_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_withheld && src_write |=> rsv_hit_turn);

  a_turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_hit_turn && !rsv_i |=> rsv_hit_turn);

  a_turn_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_hit_turn && rsv_i |=> !rsv_hit_turn);

  // WAIT BOUNDS
  // Cycles in which the port leaves an offered head or the queue waits for reserved data
  // array beats are not counted.
  logic counted;
  logic [LIMIT_W-1:0] withhold_cycles_q;
  logic [NUM_SOURCES-1:0][LIMIT_W-1:0] wait_cycles_q;

  assign counted = !(count_q != '0 && !dist_rsp_pop_i) && !(count_q == '0 && reserved_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withhold_cycles_q <= '0;
    end else if (!rsv_withheld || src_write) begin
      withhold_cycles_q <= '0;
    end else if (counted && withhold_cycles_q != '1) begin
      withhold_cycles_q <= withhold_cycles_q + 1'b1;
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_cycles_q[source] <= '0;
      end else if (!src_wait_i[source]) begin
        wait_cycles_q[source] <= '0;
      end else if (counted && wait_cycles_q[source] != '1) begin
        wait_cycles_q[source] <= wait_cycles_q[source] + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_cycles_q[source] <= LIMIT_W'(WAIT_LIMIT));
  end

  a_withhold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      withhold_cycles_q <= LIMIT_W'(WITHHOLD_LIMIT));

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
    .DEPTH      (DEPTH),
    .NUM_SOURCES(NUM_SOURCES),
    .WAIT_GRACE (WAIT_GRACE)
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
    .src_wait_i      (src_wait_i),
    .count_q         (count_q),
    .reserved_q      (reserved_q),
    .rsv_withheld    (rsv_state_q == RSV_WITHHELD),
    .rsv_hit_turn    (rsv_state_q == RSV_HIT_TURN),
    .src_waited      (src_waited)
);
