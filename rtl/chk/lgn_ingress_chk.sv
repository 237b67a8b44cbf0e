// Assertions on ingress handshakes, tracker allocation and the retry and credit state.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_ingress_chk
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned REJ_DEPTH = 3,
    parameter int unsigned MT_WAIT = 2,
    localparam int unsigned REJ_COUNT_W = $clog2(REJ_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                                              dist_ing_req_valid_i,
    input logic                                              ing_dist_req_ready_o,
    input lgn_slice_req_t                                    dist_ing_req_i,
    input logic           [  NUM_PORTS-1:0][NUM_CLASSES-1:0] ing_dist_grant_o,
    input logic                                              mt_ing_sweep_done_i,
    input logic           [   TRACKERS-1:0]                  trk_ing_free_i,
    input logic           [        TRK_W:0]                  trk_ing_busy_read_i,
    input logic           [        TRK_W:0]                  trk_ing_busy_write_i,
    input logic           [        TRK_W:0]                  trk_ing_busy_maint_i,
    input logic                                              ing_trk_alloc_valid_o,
    input logic           [      TRK_W-1:0]                  ing_trk_alloc_trk_o,
    input lgn_trk_attr_t                                     ing_trk_alloc_attr_o,
    input logic                                              mt_ing_alloc_req_i,
    input logic                                              ing_mt_alloc_gnt_o,
    input logic           [  NUM_PORTS-1:0]                  ing_rej_valid_o,
    input lgn_rej_t       [  NUM_PORTS-1:0]                  ing_rej_o,
    input logic           [  NUM_PORTS-1:0]                  dist_ing_rej_pop_i,
    input logic           [  NUM_PORTS-1:0]                  ing_dist_rej_room_o,
    input logic                                              ing_lbuf_wr_valid_o,
    input lgn_lbuf_wr_t                                      ing_lbuf_wr_o,
    input logic           [NUM_CLASSES-1:0]                  ing_tp_head_valid_o,
    input logic           [NUM_CLASSES-1:0]                  tp_ing_head_pop_i,
    input logic           [NUM_CLASSES-1:0][      TRK_W-1:0] ing_tp_head_trk_o,

    // INTERNAL STATE
    input logic                                                        complete,
    input logic                                                        count_ok,
    input logic                                                        retried,
    input logic           [NUM_PORTS*NUM_CLASSES-1:0]                  pair_retry,
    input logic                                                        alloc_req,
    input logic                                                        rej_push,
    input logic           [            NUM_PORTS-1:0]                  rej_push_port,
    input logic           [            NUM_PORTS-1:0]                  rej_fifo_ready,
    input logic           [            NUM_PORTS-1:0][REJ_COUNT_W-1:0] rej_count,
    input logic           [          NUM_CLASSES-1:0]                  queue_push,
    input logic           [          NUM_CLASSES-1:0][      TRK_W-1:0] queue_trk,
    input logic           [          NUM_CLASSES-1:0]                  queue_ready,
    input logic           [          NUM_CLASSES-1:0]                  body_valid,
    input logic                                                        mt_blocked,
    input logic                                                        mt_force,
    input logic                                                        wr_first,
    input logic                                                        wr_second,
    input lgn_lbuf_wr_t                                                beat_first,
    input lgn_lbuf_wr_t                                                beat_second,
    input logic                                                        slot0_valid_q,
    input logic                                                        slot0_final_q,
    input logic                                                        slot1_valid_q,
    input logic                                                        hdr_valid_q,
    input lgn_slice_req_t                                              hdr_q,
    input logic           [NUM_PORTS*NUM_CLASSES-1:0][     OWED_W-1:0] owed_q,
    input logic           [NUM_PORTS*NUM_CLASSES-1:0][        TRK_W:0] rsv_q,
    input logic           [          NUM_CLASSES-1:0][        TRK_W:0] rsv_total_q,
    input logic           [NUM_PORTS*NUM_CLASSES-1:0]                  fire_gnt,
    input logic           [NUM_PORTS*NUM_CLASSES-1:0]                  consume,
    input logic                                                        credited,
    input logic                                                        req_cls,
    input logic           [          NUM_CLASSES-1:0]                  owed_any,
    input logic           [          NUM_CLASSES-1:0]                  admit_ok,
    input logic                                                        maint_ok
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned SUM_W = TRK_W + 4;

  // REQUEST CHANNEL
  a_ready_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      mt_ing_sweep_done_i
  ) |-> !ing_dist_req_ready_o);

  // Once the sweep is done, ready is low only in the cycle after mt_force
  a_ready_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mt_ing_sweep_done_i && !mt_force |=> ing_dist_req_ready_o);

  a_ready_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_force |=> !ing_dist_req_ready_o);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_ing_req_valid_i && !ing_dist_req_ready_o |=>
      dist_ing_req_valid_i && $stable(
      dist_ing_req_i
  ));

  // The second beat of a request comes from the port of its header.
  a_beats_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_valid_q && dist_ing_req_valid_i |-> dist_ing_req_i.port == hdr_q.port);

  // The slice relies on the header decode made by the distributor.
  a_header_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_ing_req_valid_i && !hdr_valid_q |->
      dist_ing_req_i.decode == decode_of_header(
      dist_ing_req_i.req.addr[OFFSET_W-1:0],
      dist_ing_req_i.req.len,
      dist_ing_req_i.req.opcode,
      dist_ing_req_i.req.part
  ));

  // One outcome for every request: a tracker or exactly one response.
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |-> alloc_req != rej_push);

  // A request with the wrong number of transfers gets ERROR.
  a_count_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && !count_ok |-> rej_push && !alloc_req);

  // The credit block's own view of a retry agrees with the response.
  a_retry_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retried == (pair_retry != '0));

  // Uncredited requests and maintenance take a tracker only where the grant's view,
  // after the grant of the cycle, leaves one.
  a_admit_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req && !credited |-> admit_ok[req_cls] && !owed_any[req_cls]);

  a_maint_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_mt_alloc_gnt_o |-> maint_ok);

  // MAINTENANCE WAIT
  // Maintenance waits through at most MT_WAIT completed requests, and the cycle after the
  // last of them is kept free of requests.
  a_mt_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_blocked [* MT_WAIT] |-> mt_force);

  a_mt_force_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_force |-> mt_blocked);

  a_mt_force_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_force |=> !complete);

  // An earlier bubble would cost the requests more than one cycle in MT_WAIT + 1
  for (genvar back = 1; back < MT_WAIT; back++) begin : g_mt_wait
    a_mt_force_late :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mt_force |-> $past(mt_blocked, back));
  end

  // QUEUES NEVER REFUSE
  a_rej_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rej_push_port & ~rej_fifo_ready) == '0);

  a_rej_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rej_push == (rej_push_port != '0));

  // A class queue is its head register and the FIFO behind it.
  a_class_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_push & ~queue_ready) == '0);

  a_head_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (body_valid & ~ing_tp_head_valid_o) == '0);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_ing_head_pop_i & ~ing_tp_head_valid_o) == '0);

  // CLASS QUEUE ORDER
  // A plain FIFO per class, kept here, gives the head that each cycle must show.
  localparam int unsigned REF_COUNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned REF_PTR_W = $clog2(TRACKERS);
  localparam logic [REF_PTR_W-1:0] REF_LAST = REF_PTR_W'(TRACKERS - 1);

  for (genvar queue = 0; queue < NUM_CLASSES; queue++) begin : g_queue
    logic [TRK_W-1:0] ref_entry_q[TRACKERS];
    logic [REF_PTR_W-1:0] ref_wr_q;
    logic [REF_PTR_W-1:0] ref_rd_q;
    logic [REF_COUNT_W-1:0] ref_count_q;
    logic ref_pop;

    assign ref_pop = tp_ing_head_pop_i[queue] && (ref_count_q != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_wr_q    <= '0;
        ref_rd_q    <= '0;
        ref_count_q <= '0;
      end else begin
        if (queue_push[queue]) begin
          ref_wr_q <= (ref_wr_q == REF_LAST) ? '0 : ref_wr_q + 1'b1;
        end
        if (ref_pop) begin
          ref_rd_q <= (ref_rd_q == REF_LAST) ? '0 : ref_rd_q + 1'b1;
        end
        ref_count_q <= ref_count_q + REF_COUNT_W'(queue_push[queue]) - REF_COUNT_W'(ref_pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_push[queue]) begin
        ref_entry_q[ref_wr_q] <= queue_trk[queue];
      end
    end

    a_head_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_tp_head_valid_o[queue] == (ref_count_q != '0));

    a_head_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_tp_head_valid_o[queue] |-> ing_tp_head_trk_o[queue] == ref_entry_q[ref_rd_q]);
  end

  // REFUSAL QUEUES
  a_rej_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dist_ing_rej_pop_i & ~ing_rej_valid_o) == '0);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rej
    // The distributor's room flag, one cycle behind the count it stands for
    a_rej_room_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_dist_rej_room_o[port] == (rej_count[port] <= REJ_COUNT_W'(REJ_DEPTH - 2)));

    a_rej_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_rej_valid_o[port] && !dist_ing_rej_pop_i[port] |=> ing_rej_valid_o[port] && $stable(
        ing_rej_o[port]
    ));

    a_rej_type :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_rej_valid_o[port] |-> ing_rej_o[port].rtype inside {RSP_ERROR, RSP_RETRY});
  end

  // TRACKER ALLOCATION
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_trk_alloc_valid_o |-> trk_bit(
      NUM_TRK'(trk_ing_free_i), ing_trk_alloc_trk_o
  ));

  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_trk_alloc_valid_o && $past(
      ing_trk_alloc_valid_o
  ) |-> ing_trk_alloc_trk_o != $past(
      ing_trk_alloc_trk_o
  ));

  a_maint_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_mt_alloc_gnt_o |-> ing_trk_alloc_valid_o && mt_ing_alloc_req_i && !alloc_req);

  // LINE BUFFER WRITES
  // The head slot is written every cycle, so only an entry still in slot1 can be in the
  // way of a two-beat write.
  a_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot1_valid_q |-> !wr_second);

  a_write_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_second |-> wr_first);

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot1_valid_q |-> slot0_valid_q);

  // The first beat of a two-beat write goes out just ahead of its final one
  a_write_final_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot0_valid_q && !slot0_final_q |=>
      slot0_valid_q && slot0_final_q && ing_lbuf_wr_o.trk == $past(
      ing_lbuf_wr_o.trk
  ));

  // A plain FIFO of line buffer writes, one out in every cycle, gives the write and the
  // class queue push that each cycle must show.
  localparam int unsigned WR_DEPTH = 4;
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);
  localparam int unsigned WR_COUNT_W = $clog2(WR_DEPTH + 1);

  lgn_lbuf_wr_t wr_entry_q[WR_DEPTH];
  logic [WR_DEPTH-1:0] wr_final_q;
  logic [WR_PTR_W-1:0] wr_head_q;
  logic [WR_COUNT_W-1:0] wr_count_q;
  logic [WR_PTR_W-1:0] wr_tail;
  logic wr_pop;
  lgn_lbuf_wr_t wr_head;
  logic wr_head_final;

  assign wr_pop = wr_count_q != '0;
  assign wr_tail = wr_head_q + WR_PTR_W'(wr_count_q);
  assign wr_head = wr_entry_q[wr_head_q];
  assign wr_head_final = wr_final_q[wr_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_head_q  <= '0;
      wr_count_q <= '0;
    end else begin
      wr_head_q <= wr_head_q + WR_PTR_W'(wr_pop);
      wr_count_q <= wr_count_q - WR_COUNT_W'(wr_pop) + WR_COUNT_W'(wr_first) +
          WR_COUNT_W'(wr_second);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_first) begin
      wr_entry_q[wr_tail] <= beat_first;
      wr_final_q[wr_tail] <= !wr_second;
    end
    if (wr_second) begin
      wr_entry_q[wr_tail+WR_PTR_W'(1)] <= beat_second;
      wr_final_q[wr_tail+WR_PTR_W'(1)] <= 1'b1;
    end
  end

  a_write_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count_q <= WR_COUNT_W'(2));

  a_write_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_lbuf_wr_valid_o == wr_pop);

  a_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_lbuf_wr_valid_o |-> ing_lbuf_wr_o == wr_head && slot0_final_q == wr_head_final);

  // A write joins its class queue with its final line buffer write
  a_write_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push[CLS_WRITE] == (wr_pop && wr_head_final));

  a_write_queued_trk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push[CLS_WRITE] |-> queue_trk[CLS_WRITE] == wr_head.trk);

  // Reserved trackers are never more than the trackers that are not busy.
  a_reservations_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      SUM_W'(rsv_total_q[0]) + SUM_W'(rsv_total_q[1]) + SUM_W'(trk_ing_busy_read_i) +
      SUM_W'(trk_ing_busy_write_i) + SUM_W'(trk_ing_busy_maint_i) <= SUM_W'(TRACKERS));

  // CREDITS
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    a_owed_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[pair] <= OWED_W'(OWED_MAX));

    a_fire_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire_gnt[pair] |-> owed_q[pair] != '0);

    a_consume_rsv :
    assert property (@(posedge clk_i) disable iff (!rst_ni) consume[pair] |-> rsv_q[pair] != '0);

    // No grant without a reservation behind it.
    a_grant_rsv :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ing_dist_grant_o[pair/NUM_CLASSES][pair%NUM_CLASSES] |-> rsv_q[pair] != '0);
  end

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
    logic [SUM_W-1:0] sum;
    always_comb begin
      sum = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        sum = sum + SUM_W'(rsv_q[port*NUM_CLASSES+cls]);
      end
    end

    a_rsv_total :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sum == SUM_W'(rsv_total_q[cls]));
  end

  // STATE DUMP
  // The testbench's cycle watchdog asks for it through DPI, because the bench cannot reach
  // into a slice that is verilated as its own block.
  import "DPI-C" function int lgn_dump_requested();

  always @(posedge clk_i) begin
    if (lgn_dump_requested() != 0) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        $display("DUMP %m: class %0d queue head %s, %0d reserved", cls,
                 ing_tp_head_valid_o[cls] ? $sformatf("tracker %0d", ing_tp_head_trk_o[cls])
                 : "empty", rsv_total_q[cls]);
      end
      for (int index = 0; index < NUM_PORTS * NUM_CLASSES; index++) begin
        if ((owed_q[index] != '0) || (rsv_q[index] != '0)) begin
          $display("DUMP %m: port %0d class %0d owed %0d reserved %0d", index / NUM_CLASSES,
                   index % NUM_CLASSES, owed_q[index], rsv_q[index]);
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_ingress lgn_ingress_chk #(
    .TRACKERS (TRACKERS),
    .REJ_DEPTH(REJ_DEPTH),
    .MT_WAIT  (MT_WAIT)
) u_lgn_ingress_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .dist_ing_req_valid_i (dist_ing_req_valid_i),
    .ing_dist_req_ready_o (ing_dist_req_ready_o),
    .dist_ing_req_i       (dist_ing_req_i),
    .ing_dist_grant_o     (ing_dist_grant_o),
    .mt_ing_sweep_done_i  (mt_ing_sweep_done_i),
    .trk_ing_free_i       (trk_ing_free_i),
    .trk_ing_busy_read_i  (trk_ing_busy_read_i),
    .trk_ing_busy_write_i (trk_ing_busy_write_i),
    .trk_ing_busy_maint_i (trk_ing_busy_maint_i),
    .ing_trk_alloc_valid_o(ing_trk_alloc_valid_o),
    .ing_trk_alloc_trk_o  (ing_trk_alloc_trk_o),
    .ing_trk_alloc_attr_o (ing_trk_alloc_attr_o),
    .mt_ing_alloc_req_i   (mt_ing_alloc_req_i),
    .ing_mt_alloc_gnt_o   (ing_mt_alloc_gnt_o),
    .ing_rej_valid_o      (ing_rej_valid_o),
    .ing_rej_o            (ing_rej_o),
    .dist_ing_rej_pop_i   (dist_ing_rej_pop_i),
    .ing_dist_rej_room_o  (ing_dist_rej_room_o),
    .ing_lbuf_wr_valid_o  (ing_lbuf_wr_valid_o),
    .ing_lbuf_wr_o        (ing_lbuf_wr_o),
    .ing_tp_head_valid_o  (ing_tp_head_valid_o),
    .tp_ing_head_pop_i    (tp_ing_head_pop_i),
    .ing_tp_head_trk_o    (ing_tp_head_trk_o),
    .complete             (complete),
    .count_ok             (count_ok),
    .retried              (complete && (outcome == OUT_RETRY)),
    .pair_retry           (u_credit.retry),
    .alloc_req            (alloc_req),
    .rej_push             (rej_push),
    .rej_push_port        (rej_push_port),
    .rej_fifo_ready       (rej_fifo_ready),
    .rej_count            (rej_count),
    .queue_push           (queue_push),
    .queue_trk            (queue_trk),
    .queue_ready          (queue_ready),
    .body_valid           (body_valid),
    .mt_blocked           (mt_blocked),
    .mt_force             (mt_force),
    .wr_first             (wr_first),
    .wr_second            (wr_second),
    .beat_first           (beat_first),
    .beat_second          (beat_second),
    .slot0_valid_q        (slot0_valid_q),
    .slot0_final_q        (slot0_final_q),
    .slot1_valid_q        (slot1_valid_q),
    .hdr_valid_q          (hdr_valid_q),
    .hdr_q                (hdr_q),
    .owed_q               (u_credit.owed_q),
    .rsv_q                (u_credit.rsv_q),
    .rsv_total_q          (u_credit.rsv_total_q),
    .fire_gnt             (u_credit.fire_gnt),
    .consume              (u_credit.consume),
    .credited             (credited),
    .req_cls              (cls),
    .owed_any             (owed_any),
    .admit_ok             (admit_ok),
    .maint_ok             (maint_ok)
);
