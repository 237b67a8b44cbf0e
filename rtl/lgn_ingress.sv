// Slice ingress: legality checks, tracker admission, retry and credit, class queues.
module lgn_ingress
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

    // DISTRIBUTOR
    input  logic                                            dist_ing_req_valid_i,
    output logic                                            ing_dist_req_ready_o,
    input  lgn_slice_req_t                                  dist_ing_req_i,
    output logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] ing_dist_grant_o,
    input  logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_ing_claim_i,
    input  logic                                            mt_ing_sweep_done_i,

    // TRACKERS
    input  logic          [TRACKERS-1:0] trk_ing_free_i,
    input  logic          [     TRK_W:0] trk_ing_busy_read_i,
    input  logic          [     TRK_W:0] trk_ing_busy_write_i,
    input  logic          [     TRK_W:0] trk_ing_busy_maint_i,
    output logic                         ing_trk_alloc_valid_o,
    output logic          [   TRK_W-1:0] ing_trk_alloc_trk_o,
    output lgn_trk_attr_t                ing_trk_alloc_attr_o,

    // MAINTENANCE
    input  logic                      mt_ing_alloc_req_i,
    input  lgn_trk_attr_t             mt_ing_alloc_attr_i,
    output logic                      ing_mt_alloc_gnt_o,
    output logic          [TRK_W-1:0] ing_mt_alloc_trk_o,

    // LINE BUFFER
    output logic                     ing_lbuf_alloc_valid_o,
    output logic         [TRK_W-1:0] ing_lbuf_alloc_trk_o,
    output logic                     ing_lbuf_wr_valid_o,
    output lgn_lbuf_wr_t             ing_lbuf_wr_o,

    // CLASS QUEUES
    output logic [NUM_CLASSES-1:0]            ing_tp_head_valid_o,
    output logic [NUM_CLASSES-1:0][TRK_W-1:0] ing_tp_head_trk_o,
    input  logic [NUM_CLASSES-1:0]            tp_ing_head_pop_i,

    // REFUSALS AND ERRORS
    output logic         [NUM_PORTS-1:0] ing_rej_valid_o,
    output lgn_rej_t     [NUM_PORTS-1:0] ing_rej_o,
    input  logic         [NUM_PORTS-1:0] dist_ing_rej_pop_i,
    output logic         [NUM_PORTS-1:0] ing_dist_rej_room_o,
    output lgn_err_evt_t                 ing_err_o
);

  // SIZE LIMITS
  if (size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS));
  end

  // The distributor sends a port's header only while its refusal queue holds at most
  // REJ_DEPTH - 2 entries, since one more of its requests may be on the way uncounted. Three
  // entries let a port be refused in every cycle while the distributor takes one a cycle.
  localparam int unsigned REJ_DEPTH = 3;
  localparam int unsigned REJ_COUNT_W = $clog2(REJ_DEPTH + 1);
  // Maintenance waits through at most MT_WAIT completed requests for a free allocation
  // cycle before it takes one by dropping ready.
  localparam int unsigned MT_WAIT = 2;
  localparam int unsigned MT_WAIT_W = $clog2(MT_WAIT + 1);
  localparam int unsigned LINE_BYTES = 1 << OFFSET_W;
  localparam int unsigned BEAT_BYTES = STRB_W;
  localparam int unsigned PICK_SIZE = 1 << TRK_W;
  localparam int unsigned BODY_DEPTH = TRACKERS - 1;
  localparam int unsigned BODY_COUNT_W = $clog2(BODY_DEPTH + 1);

  typedef enum logic [1:0] {
    OUT_ADMIT = 2'd0,
    OUT_RETRY = 2'd1,
    OUT_ERROR = 2'd2
  } outcome_e;

  // FRAMING
  logic ready_q;
  logic beat_fire;
  logic complete;
  logic capture;
  logic hdr_valid_q;
  lgn_slice_req_t hdr_q;
  lgn_slice_req_t header;
  logic [DATA_W-1:0] second_data;
  logic [STRB_W-1:0] second_strb;
  logic second_poison;
  logic second_present;

  // HEADER CHECK
  logic [PORT_W-1:0] port;
  logic cls;
  lgn_kind_e kind;
  logic opcode_ok;
  logic [OFFSET_W-1:0] first_byte;
  logic [OFFSET_W:0] end_byte;
  logic crosses;
  logic part_ok;
  logic count_ok;
  logic credited;
  logic rsv_here;
  logic sat_here;
  logic illegal;
  lgn_err_code_e check_code;
  outcome_e outcome;
  logic [LINE_BYTES-1:0] range_mask;
  logic [NUM_BEATS-1:0] beats;
  logic [BEAT_W-1:0] first_beat;
  logic two_writes;
  logic is_write;
  logic full_line;
  lgn_trk_attr_t req_attr;

  // TRACKER CHOICE
  logic prev_alloc_q;
  logic [TRK_W-1:0] prev_trk_q;
  logic [TRACKERS-1:0] free_mask;
  logic free_any;
  logic [TRK_W-1:0] free_idx;
  logic alloc_req;
  logic mt_ready;
  logic mt_gnt;
  logic mt_blocked;
  logic mt_force;
  logic [MT_WAIT_W-1:0] mt_wait_q;
  logic alloc_any;

  // CREDIT INTERFACE
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] owed_sat;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] rsv_avail;  // the next credited request has claimed one
  logic [NUM_CLASSES-1:0] owed_any;
  logic [NUM_CLASSES-1:0] admit_ok;
  logic [NUM_CLASSES-1:0] admit_pool;
  logic maint_ok;
  logic timeout_valid;
  logic [PORT_W-1:0] timeout_port;
  logic timeout_cls;
  logic req_err;

  // REFUSALS
  logic rej_push;
  lgn_rej_t rej_entry;
  logic [NUM_PORTS-1:0] rej_push_port;
  logic [NUM_PORTS-1:0][REJ_COUNT_W-1:0] rej_count;
  logic [NUM_PORTS-1:0][REJ_COUNT_W-1:0] rej_count_next;
  logic [NUM_PORTS-1:0] rej_fifo_ready;
  logic [NUM_PORTS-1:0] rej_room_q;

  // LINE BUFFER WRITES
  logic wr_first;
  logic wr_second;
  logic slot0_valid_q;
  logic slot0_final_q;
  lgn_lbuf_wr_t slot0_q;
  logic slot1_valid_q;
  logic slot1_final_q;
  lgn_lbuf_wr_t slot1_q;
  lgn_lbuf_wr_t beat_first;
  lgn_lbuf_wr_t beat_second;

  // CLASS QUEUES
  logic [NUM_CLASSES-1:0] queue_push;
  logic [NUM_CLASSES-1:0][TRK_W-1:0] queue_trk;
  logic [NUM_CLASSES-1:0] queue_ready;
  logic [NUM_CLASSES-1:0] head_valid_q;
  logic [NUM_CLASSES-1:0][TRK_W-1:0] head_trk_q;
  logic [NUM_CLASSES-1:0] head_take;
  logic [NUM_CLASSES-1:0] body_push;
  logic [NUM_CLASSES-1:0] body_pop;
  logic [NUM_CLASSES-1:0] body_valid;
  logic [NUM_CLASSES-1:0] body_ready;
  logic [NUM_CLASSES-1:0][TRK_W-1:0] body_trk;
  logic [NUM_CLASSES-1:0][BODY_COUNT_W-1:0] body_count;

  // FRAMING
  // A request ends at last or at its second transfer, because the distributor drops the
  // rest. It is checked in the cycle of its final transfer, and the header of a two-beat
  // request waits in hdr_q for one cycle.
  assign ing_dist_req_ready_o = ready_q;
  assign beat_fire = dist_ing_req_valid_i && ready_q;
  assign complete = beat_fire && (hdr_valid_q || dist_ing_req_i.req.last);
  assign capture = beat_fire && !hdr_valid_q && !dist_ing_req_i.req.last;
  assign header = hdr_valid_q ? hdr_q : dist_ing_req_i;
  assign second_data = dist_ing_req_i.req.data;
  assign second_strb = dist_ing_req_i.req.strb;
  assign second_poison = dist_ing_req_i.req.poison;
  assign second_present = hdr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
    end else if (beat_fire) begin
      hdr_valid_q <= capture;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else if (capture) begin
      hdr_q <= dist_ing_req_i;
    end
  end

  // HEADER CHECK
  // The distributor decodes the header before its slice register, so the checks here
  // start from its flops.
  assign port = header.port;
  assign cls = header.decode.cls;
  assign opcode_ok = header.decode.opcode_ok;
  assign first_byte = header.req.addr[OFFSET_W-1:0];
  assign end_byte = header.decode.end_byte;
  assign crosses = header.decode.crosses;
  assign part_ok = header.decode.part_ok;
  assign credited = header.req.credited;
  assign rsv_here = rsv_avail[port][cls];
  assign sat_here = owed_sat[port][cls];
  assign illegal = !opcode_ok || crosses || !part_ok || (credited && !rsv_here);

  always_comb begin
    unique case (header.req.opcode)
      OPC_READ:  kind = KIND_READ;
      OPC_STASH: kind = KIND_STASH;
      default:   kind = KIND_WRITE;
    endcase
  end

  always_comb begin
    if (!opcode_ok) begin
      check_code = ERR_REQ_OPCODE;
    end else if (crosses) begin
      check_code = ERR_REQ_CROSS;
    end else if (!part_ok) begin
      check_code = ERR_REQ_PART;
    end else if (credited && !rsv_here) begin
      check_code = ERR_REQ_CREDIT;
    end else begin
      check_code = ERR_REQ_FRAME;
    end
  end

  // A write or stash that touches both line beats has two transfers, any other request
  // one. A second transfer without last stands for a longer request.
  assign count_ok = hdr_valid_q ? (header.decode.two_beats && dist_ing_req_i.req.last) :
      !header.decode.two_beats;

  // An uncredited request of a class with credits owed is retried, so that freed trackers
  // reach the ports that were retried first. The admission of each class is ready before
  // the request arrives, which then only selects.
  assign admit_pool = {NUM_CLASSES{free_any}} & ~owed_any & admit_ok;

  always_comb begin
    if (illegal || !count_ok) begin
      outcome = OUT_ERROR;
    end else if (credited ? free_any : admit_pool[cls]) begin
      outcome = OUT_ADMIT;
    end else begin
      outcome = OUT_RETRY;
    end
  end

  // Byte range and beats
  always_comb begin
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      range_mask[byte_index] = (OFFSET_W'(byte_index) >= first_byte) &&
          ((OFFSET_W + 1)'(byte_index) <= end_byte);
    end
  end

  assign beats[0] = first_byte < OFFSET_W'(BEAT_BYTES);
  assign beats[1] = end_byte >= (OFFSET_W + 1)'(BEAT_BYTES);
  assign first_beat = beats[0] ? 1'b0 : 1'b1;
  assign is_write = kind != KIND_READ;
  assign two_writes = is_write && (&beats) && second_present;
  assign full_line = is_write && (first_byte == '0) && (end_byte == (OFFSET_W + 1)'(LINE_BYTES - 1)) &&
      (&header.req.strb) && second_present && (&second_strb);

  always_comb begin
    req_attr = '0;
    req_attr.port = port;
    req_attr.rid = header.req.rid;
    req_attr.kind = kind;
    req_attr.cls = cls;
    req_attr.part = header.req.part[PART_W-1:0];
    req_attr.line = header.req.addr[ADDR_W-1:OFFSET_W];
    req_attr.offset = first_byte;
    req_attr.len = header.req.len;
    req_attr.beats = beats;
    req_attr.full = full_line;
  end

  always_comb begin
    beat_first = '0;
    beat_first.beat = first_beat;
    beat_first.data = header.req.data;
    beat_first.strb = header.req.strb & range_mask[first_beat*BEAT_BYTES+:BEAT_BYTES];
    beat_first.poison = header.req.poison;
    beat_first.trk = free_idx;
    beat_second = '0;
    beat_second.beat = 1'b1;
    beat_second.data = second_data;
    beat_second.strb = second_strb & range_mask[BEAT_BYTES+:BEAT_BYTES];
    beat_second.poison = second_poison;
    beat_second.trk = free_idx;
  end

  // TRACKER CHOICE
  // The free vector lags the allocation by one cycle, so the tracker taken in the previous
  // cycle is masked here. The lowest free tracker is found by a tree of pairwise picks, so
  // its depth grows with the log of the tracker count.
  assign free_mask = trk_ing_free_i & ~(prev_alloc_q ? (TRACKERS'(1) << prev_trk_q) : '0);

  for (genvar level = 0; level <= TRK_W; level++) begin : g_pick
    localparam int unsigned NODES = PICK_SIZE >> level;
    logic [NODES-1:0] valid;
    logic [NODES-1:0][TRK_W-1:0] index;

    if (level == 0) begin : g_leaf
      assign valid = PICK_SIZE'(free_mask);
      for (genvar trk = 0; trk < NODES; trk++) begin : g_trk
        assign index[trk] = TRK_W'(trk);
      end
    end else begin : g_node
      for (genvar node = 0; node < NODES; node++) begin : g_pair
        assign valid[node] = g_pick[level-1].valid[2*node] || g_pick[level-1].valid[2*node+1];
        assign index[node] = g_pick[level-1].valid[2*node] ? g_pick[level-1].index[2*node] :
            g_pick[level-1].index[2*node+1];
      end
    end
  end

  assign free_any = g_pick[TRK_W].valid[0];
  assign free_idx = free_any ? g_pick[TRK_W].index[0] : '0;

  assign alloc_req = complete && (outcome == OUT_ADMIT);

  // Maintenance takes the allocation port in a cycle without a completed request, such as
  // an idle cycle or the first transfer of a two-beat request. After MT_WAIT cycles in
  // which a request was in the way, the next cycle is kept free by dropping ready, so the
  // requests lose at most one cycle in MT_WAIT + 1 to maintenance.
  assign mt_ready = mt_ing_alloc_req_i && maint_ok && free_any;
  assign mt_gnt = mt_ready && !complete;
  assign mt_blocked = mt_ready && complete;
  assign mt_force = mt_blocked && (mt_wait_q == MT_WAIT_W'(MT_WAIT - 1));
  assign alloc_any = alloc_req || mt_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mt_wait_q <= '0;
    end else if (!mt_blocked) begin
      mt_wait_q <= '0;
    end else if (!mt_force) begin
      mt_wait_q <= mt_wait_q + MT_WAIT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_alloc_q <= 1'b0;
    end else begin
      prev_alloc_q <= alloc_any;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_trk_q <= '0;
    end else if (alloc_any) begin
      prev_trk_q <= free_idx;
    end
  end

  assign ing_trk_alloc_valid_o = alloc_any;
  assign ing_trk_alloc_trk_o = free_idx;
  assign ing_trk_alloc_attr_o = mt_gnt ? mt_ing_alloc_attr_i : req_attr;
  assign ing_lbuf_alloc_valid_o = alloc_any;
  assign ing_lbuf_alloc_trk_o = free_idx;
  assign ing_mt_alloc_gnt_o = mt_gnt;
  assign ing_mt_alloc_trk_o = free_idx;

  // RETRY AND CREDIT
  assign req_err = complete && ((outcome == OUT_ERROR) || ((outcome == OUT_RETRY) && sat_here));

  lgn_ingress_credit #(
      .TRACKERS(TRACKERS)
  ) u_credit (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_ing_busy_read_i (trk_ing_busy_read_i),
      .trk_ing_busy_write_i(trk_ing_busy_write_i),
      .trk_ing_busy_maint_i(trk_ing_busy_maint_i),
      .alloc_valid_i       (alloc_any),
      .alloc_pool_i        (mt_gnt || !credited),
      .alloc_maint_i       (mt_gnt),
      .alloc_cls_i         (cls),
      .req_valid_i         (complete),
      .req_port_i          (port),
      .req_cls_i           (cls),
      .req_credited_i      (credited),
      .req_legal_i         (opcode_ok && !crosses && part_ok && count_ok),
      .free_any_i          (free_any),
      .claim_i             (dist_ing_claim_i),
      .owed_sat_o          (owed_sat),
      .rsv_claimed_o       (rsv_avail),
      .owed_any_o          (owed_any),
      .admit_ok_o          (admit_ok),
      .maint_ok_o          (maint_ok),
      .ing_dist_grant_o    (ing_dist_grant_o),
      .timeout_valid_o     (timeout_valid),
      .timeout_port_o      (timeout_port),
      .timeout_cls_o       (timeout_cls)
  );

  // ERROR EVENTS
  // A request error and a reservation time-out can meet in one cycle. The credit block
  // expires at most one reservation a cycle, so extra is at most one here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_err_o <= '0;
    end else begin
      ing_err_o <= '0;
      if (req_err && (outcome == OUT_ERROR)) begin
        ing_err_o.valid <= 1'b1;
        ing_err_o.code  <= check_code;
        ing_err_o.info  <= header.req.addr;
        ing_err_o.extra <= ERR_EXTRA_W'(timeout_valid);
      end else if (req_err) begin
        ing_err_o.valid <= 1'b1;
        ing_err_o.code  <= ERR_REQ_OWED_SAT;
        ing_err_o.info  <= ERR_INFO_W'({cls, port});
        ing_err_o.extra <= ERR_EXTRA_W'(timeout_valid);
      end else if (timeout_valid) begin
        ing_err_o.valid <= 1'b1;
        ing_err_o.code  <= ERR_REQ_RSV_TIMEOUT;
        ing_err_o.info  <= ERR_INFO_W'({timeout_cls, timeout_port});
      end
    end
  end

  // REFUSALS
  // RETRY and ERROR leave the slice beside its response queues, one queue per port, and
  // wait for no response queued before them.
  assign rej_push = complete && (outcome != OUT_ADMIT);

  always_comb begin
    rej_entry = '0;
    rej_entry.rtype = (outcome == OUT_ERROR) ? RSP_ERROR : RSP_RETRY;
    rej_entry.rid = header.req.rid;
    rej_entry.cls = cls;
  end

  for (genvar port_index = 0; port_index < NUM_PORTS; port_index++) begin : g_rej
    assign rej_push_port[port_index] = rej_push && port == PORT_W'(port_index);
    assign rej_count_next[port_index] = rej_count[port_index] +
        REJ_COUNT_W'(rej_push_port[port_index]) - REJ_COUNT_W'(dist_ing_rej_pop_i[port_index]);

    // The room flag is the count of the next cycle compared, so it leaves on a flop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rej_room_q[port_index] <= 1'b1;
      end else begin
        rej_room_q[port_index] <= (rej_count_next[port_index] <= REJ_COUNT_W'(REJ_DEPTH - 2));
      end
    end

    lgn_fifo #(
        .WIDTH($bits(lgn_rej_t)),
        .DEPTH(REJ_DEPTH)
    ) u_rej_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rej_push_port[port_index]),
        .in_ready_o (rej_fifo_ready[port_index]),
        .in_data_i  (rej_entry),
        .out_valid_o(ing_rej_valid_o[port_index]),
        .out_ready_i(dist_ing_rej_pop_i[port_index]),
        .out_data_o (ing_rej_o[port_index]),
        .count_o    (rej_count[port_index])
    );
  end

  assign ing_dist_rej_room_o = rej_room_q;

  // READY
  // Ready is a flop. It drops only in the cycle that maintenance takes after waiting.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= mt_ing_sweep_done_i && !mt_force;
    end
  end

  // LINE BUFFER WRITES
  // A queue of two slots, whose head is written every cycle. Transfers arrive at most one a
  // cycle, and a two-beat write adds its two beats in the cycle of its second transfer,
  // after a cycle that added none, so two slots never overflow (the bound checker holds it).
  assign wr_first = alloc_req && is_write;
  assign wr_second = alloc_req && two_writes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot0_valid_q <= 1'b0;
      slot0_final_q <= 1'b0;
      slot1_valid_q <= 1'b0;
      slot1_final_q <= 1'b0;
    end else if (slot1_valid_q) begin
      slot0_valid_q <= 1'b1;
      slot0_final_q <= slot1_final_q;
      slot1_valid_q <= wr_first;
      slot1_final_q <= !two_writes;
    end else begin
      slot0_valid_q <= wr_first;
      slot0_final_q <= !two_writes;
      slot1_valid_q <= wr_second;
      slot1_final_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot0_q <= '0;
    end else if (slot1_valid_q) begin
      slot0_q <= slot1_q;
    end else if (wr_first) begin
      slot0_q <= beat_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot1_q <= '0;
    end else if (slot1_valid_q ? wr_first : wr_second) begin
      slot1_q <= slot1_valid_q ? beat_first : beat_second;
    end
  end

  assign ing_lbuf_wr_valid_o = slot0_valid_q;
  assign ing_lbuf_wr_o = slot0_q;

  // CLASS QUEUES
  // A read joins its queue at admission, a write after its last line buffer write.
  assign queue_push[CLS_READ] = alloc_req && !is_write;
  assign queue_trk[CLS_READ] = free_idx;
  assign queue_push[CLS_WRITE] = slot0_valid_q && slot0_final_q;
  assign queue_trk[CLS_WRITE] = slot0_q.trk;

  // Each queue keeps its oldest tracker in a head register and the rest in a FIFO behind
  // it. The issue arbiter and the tracker attribute lookup then start from flops, not from
  // the FIFO's read select. A tracker pushed into an empty queue is the head in the next
  // cycle, as it would be in a plain FIFO.
  for (genvar queue = 0; queue < NUM_CLASSES; queue++) begin : g_queue
    assign head_take[queue] = !head_valid_q[queue] || tp_ing_head_pop_i[queue];
    assign body_pop[queue] = head_take[queue] && body_valid[queue];
    assign body_push[queue] = queue_push[queue] && !(head_take[queue] && !body_valid[queue]);
    assign queue_ready[queue] = body_ready[queue] || (head_take[queue] && !body_valid[queue]);

    lgn_fifo #(
        .WIDTH(TRK_W),
        .DEPTH(BODY_DEPTH)
    ) u_class_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (body_push[queue]),
        .in_ready_o (body_ready[queue]),
        .in_data_i  (queue_trk[queue]),
        .out_valid_o(body_valid[queue]),
        .out_ready_i(body_pop[queue]),
        .out_data_o (body_trk[queue]),
        .count_o    (body_count[queue])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[queue] <= 1'b0;
      end else if (head_take[queue]) begin
        head_valid_q[queue] <= body_valid[queue] || queue_push[queue];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_trk_q[queue] <= '0;
      end else if (head_take[queue] && (body_valid[queue] || queue_push[queue])) begin
        head_trk_q[queue] <= body_valid[queue] ? body_trk[queue] : queue_trk[queue];
      end
    end
  end

  assign ing_tp_head_valid_o = head_valid_q;
  assign ing_tp_head_trk_o   = head_trk_q;

  // Checked by the bound checker: the refusal queues and the class queues never refuse.
  logic unused_ready;
  assign unused_ready = (^rej_fifo_ready) ^ (^queue_ready) ^ (^body_count);

endmodule
