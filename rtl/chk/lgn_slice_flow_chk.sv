// Assertions on credits, tracker allocation and response form at the slice boundary.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_flow_chk
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // DISTRIBUTOR
    input logic                                            dist_slice_req_valid_i,
    input logic                                            slice_dist_req_ready_o,
    input lgn_slice_req_t                                  dist_slice_req_i,
    input logic           [NUM_PORTS-1:0]                  slice_dist_rsp_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0]                  slice_dist_rsp_o,
    input logic           [NUM_PORTS-1:0]                  dist_slice_rsp_pop_i,
    input logic           [NUM_PORTS-1:0]                  slice_dist_rej_room_o,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant_o,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_i,

    // INGRESS AND TRACKERS
    input logic                                          ing_trk_alloc_valid,
    input logic          [                  TRK_W-1:0]   ing_trk_alloc_trk,
    input lgn_trk_attr_t                                 ing_trk_alloc_attr,
    input logic                                          ing_mt_alloc_gnt,
    input logic          [               TRACKERS-1:0]   trk_ing_free,
    input logic                                          sweep_done,
    input logic                                          mt_alloc_req,
    input logic                                          mt_alloc_open,  // a tracker is left to maintenance

    // INGRESS STATE
    input logic                                          retry_decided,
    input logic                                          error_decided,
    input logic          [NUM_PORTS*NUM_CLASSES-1:0]     fire,
    input logic                                          timeout_valid,
    input logic          [                 PORT_W-1:0]   timeout_port,
    input logic                                          timeout_cls,
    input logic [NUM_PORTS*NUM_CLASSES-1:0][OWED_W-1:0] owed_design,
    input logic [NUM_PORTS*NUM_CLASSES-1:0][   TRK_W:0] rsv_design
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned CLAIM_DEPTH = DIST_PORT_DEPTH + 1;
  localparam int unsigned CLAIM_PTR_W = $clog2(CLAIM_DEPTH);

  // REQUEST FRAMING
  logic           req_fire;
  logic           req_complete;
  logic           mid_q;
  lgn_slice_req_t hdr_q;
  lgn_slice_req_t header;
  logic           hdr_cls;
  logic [PAIR_W-1:0] req_pair;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_o;
  assign req_complete = req_fire && (mid_q || dist_slice_req_i.req.last);
  assign header = mid_q ? hdr_q : dist_slice_req_i;
  assign hdr_cls = header.req.opcode != OPC_READ;
  assign req_pair = {header.port, hdr_cls};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= 1'b0;
    end else if (req_fire) begin
      mid_q <= !mid_q && !dist_slice_req_i.req.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire && !mid_q) begin
      hdr_q <= dist_slice_req_i;
    end
  end

  // REFUSAL ROOM
  // A header is new when it was not held at the slice in the cycle before
  logic                 req_wait_q;
  logic [NUM_PORTS-1:0] room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= 1'b0;
      room_q     <= '0;
    end else begin
      req_wait_q <= dist_slice_req_valid_i && !slice_dist_req_ready_o;
      room_q     <= slice_dist_rej_room_o;
    end
  end

  // MAINTENANCE WAITS
  // Maintenance that could take a tracker is kept from the allocation port by a completed
  // request for at most MT_WAIT cycles in a row. Ready then drops for one cycle, and for
  // no other reason once the sweep is done.
  localparam int unsigned MT_WAIT = 2;

  logic       mt_kept;
  logic       mt_take;
  logic [1:0] mt_run_q;
  logic       ready_due_q;

  assign mt_kept = mt_alloc_req && mt_alloc_open && req_complete;
  assign mt_take = mt_kept && mt_run_q == 2'(MT_WAIT - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mt_run_q    <= '0;
      ready_due_q <= 1'b0;
    end else begin
      if (!mt_kept) begin
        mt_run_q <= '0;
      end else if (mt_run_q != '1) begin
        mt_run_q <= mt_run_q + 2'd1;
      end
      ready_due_q <= sweep_done && !mt_take;
    end
  end

  // CREDIT REFERENCE
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] owed_q;
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] rsv_q;
  logic [NUM_PAIRS-1:0]              fire_q;
  logic [NUM_PAIRS-1:0]              grant;
  logic [NUM_PAIRS-1:0]              retry_event;
  logic [NUM_PAIRS-1:0]              use_event;
  logic [NUM_PAIRS-1:0]              cancel_event;
  logic [NUM_PAIRS-1:0]              timeout_event;

  // Claims
  // A reservation can be claimed from the cycle after the grant is on the slice output,
  // when the port sees its pulse. A claim takes one of its pair when any is left after a
  // time-out of the same cycle. The claim results of a pair queue up in order, and a
  // credited request takes the oldest when it completes.
  logic [NUM_PAIRS-1:0][    COUNT_W-1:0] open_q;  // claimable and unclaimed
  logic [NUM_PAIRS-1:0]                  grant_q;
  logic [NUM_PAIRS-1:0]                  claim;
  logic [NUM_PAIRS-1:0]                  claim_ok;
  logic [NUM_PAIRS-1:0][CLAIM_DEPTH-1:0] result_q;
  logic [NUM_PAIRS-1:0][CLAIM_PTR_W-1:0] write_ptr_q;
  logic [NUM_PAIRS-1:0][CLAIM_PTR_W-1:0] read_ptr_q;
  logic [NUM_PAIRS-1:0][  CLAIM_PTR_W:0] queued_q;
  logic [NUM_PAIRS-1:0]                  claim_pop;
  logic [NUM_PAIRS-1:0]                  held;  // the pair's next credited request has one

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      grant[pair] = slice_dist_grant_o[pair/NUM_CLASSES][pair%NUM_CLASSES];
      claim[pair] = dist_slice_claim_i[pair/NUM_CLASSES][pair%NUM_CLASSES];
      timeout_event[pair] = timeout_valid && ({timeout_port, timeout_cls} == PAIR_W'(pair));
      claim_ok[pair] = open_q[pair] > COUNT_W'(timeout_event[pair]);
      held[pair] = (queued_q[pair] != '0) && result_q[pair][read_ptr_q[pair]];
      claim_pop[pair] = req_complete && header.req.credited && (req_pair == PAIR_W'(pair)) &&
          (queued_q[pair] != '0);
      retry_event[pair] = retry_decided && (req_pair == PAIR_W'(pair)) &&
          (owed_q[pair] != COUNT_W'(OWED_MAX));
      use_event[pair] = req_complete && header.req.credited && (req_pair == PAIR_W'(pair)) &&
          held[pair];
      cancel_event[pair] = req_complete && header.req.credited &&
          (req_pair == PAIR_W'(pair)) && !held[pair] &&
          (owed_q[pair] > COUNT_W'(fire[pair]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      grant_q     <= '0;
      result_q    <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      queued_q    <= '0;
    end else begin
      grant_q <= grant;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        open_q[pair] <= open_q[pair] + COUNT_W'(grant_q[pair]) -
            COUNT_W'(claim[pair] && claim_ok[pair]) - COUNT_W'(timeout_event[pair]);
        if (claim[pair]) begin
          result_q[pair][write_ptr_q[pair]] <= claim_ok[pair];
          write_ptr_q[pair] <= write_ptr_q[pair] + 1'b1;
        end
        if (claim_pop[pair]) begin
          read_ptr_q[pair] <= read_ptr_q[pair] + 1'b1;
        end
        queued_q[pair] <= queued_q[pair] + (CLAIM_PTR_W + 1)'(claim[pair]) -
            (CLAIM_PTR_W + 1)'(claim_pop[pair]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      rsv_q  <= '0;
      fire_q <= '0;
    end else begin
      fire_q <= fire;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        owed_q[pair] <= owed_q[pair] + COUNT_W'(retry_event[pair]) - COUNT_W'(fire[pair]) -
            COUNT_W'(cancel_event[pair]);
        rsv_q[pair] <= rsv_q[pair] + COUNT_W'(fire[pair]) - COUNT_W'(use_event[pair]) -
            COUNT_W'(timeout_event[pair]);
      end
    end
  end

  // TRACKERS HELD
  // A tracker is held from its allocation until its free bit has fallen and risen again,
  // because the free vector lags the allocation by a cycle. It may be taken again in the
  // cycle its free bit rises.
  logic [TRACKERS-1:0] held_q;
  logic [TRACKERS-1:0] seen_busy_q;
  logic [TRACKERS-1:0] held_now;

  assign held_now = held_q & ~(seen_busy_q & trk_ing_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      seen_busy_q <= '0;
    end else begin
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (ing_trk_alloc_valid && ing_trk_alloc_trk == TRK_W'(trk)) begin
          held_q[trk] <= 1'b1;
          seen_busy_q[trk] <= 1'b0;
        end else if (held_q[trk] && !trk_ing_free[trk]) begin
          seen_busy_q[trk] <= 1'b1;
        end else if (held_q[trk] && seen_busy_q[trk]) begin
          held_q[trk] <= 1'b0;
        end
      end
    end
  end

  // RESPONSE FORM
  logic [NUM_PORTS-1:0] rsp_fire;
  logic [NUM_PORTS-1:0] data_open_q;
  logic [NUM_PORTS-1:0][RID_W-1:0] data_rid_q;

  assign rsp_fire = slice_dist_rsp_valid_o & dist_slice_rsp_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_open_q <= '0;
      data_rid_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_fire[port]) begin
          data_open_q[port] <= slice_dist_rsp_o[port].rtype == RSP_DATA &&
              !slice_dist_rsp_o[port].last;
          data_rid_q[port] <= slice_dist_rsp_o[port].rid;
        end
      end
    end
  end

  // REQUEST PROPERTIES
  a_header_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_slice_req_valid_i && !mid_q && !req_wait_q |-> room_q[dist_slice_req_i.port]);

  a_maint_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mt_kept |-> mt_run_q < 2'(MT_WAIT));

  a_ready_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_dist_req_ready_o == ready_due_q);

  // CREDIT PROPERTIES
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    // The slice queues a claim result for every credited request in flight
    a_claim_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claim[pair] |-> queued_q[pair] - (CLAIM_PTR_W + 1)'(claim_pop[pair]) <
        (CLAIM_PTR_W + 1)'(CLAIM_DEPTH));

    a_credited_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_complete && header.req.credited && req_pair == PAIR_W'(pair) |->
        queued_q[pair] != '0);

    a_fire_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire[pair] |-> owed_q[pair] != '0);

    a_grant_fire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[pair] == fire_q[pair]);

    a_owed_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_design[pair] == OWED_W'(owed_q[pair]));

    a_rsv_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsv_design[pair] == (TRK_W + 1)'(rsv_q[pair]));
  end

  a_credited_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_complete && header.req.credited && held[req_pair] |-> !retry_decided);

  // TRACKER PROPERTIES
  a_alloc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_trk_alloc_valid |-> int'(ing_trk_alloc_trk) < TRACKERS);

  a_admit_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_complete |-> (ing_trk_alloc_valid && !ing_mt_alloc_gnt) ==
      !(retry_decided || error_decided));

  a_admit_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_complete && ing_trk_alloc_valid && !ing_mt_alloc_gnt |->
      ing_trk_alloc_attr.port == header.port && ing_trk_alloc_attr.rid == header.req.rid);

  a_alloc_only_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_complete && ing_trk_alloc_valid |-> ing_mt_alloc_gnt);

  a_alloc_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_trk_alloc_valid && int'(ing_trk_alloc_trk) < TRACKERS |->
      !trk_bit(NUM_TRK'(held_now), ing_trk_alloc_trk));

  // RESPONSE PROPERTIES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_single_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_fire[port] && slice_dist_rsp_o[port].rtype != RSP_DATA |->
        slice_dist_rsp_o[port].last);

    // RETRY leaves by the refusal queues alone
    a_no_retry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slice_dist_rsp_valid_o[port] |-> slice_dist_rsp_o[port].rtype != RSP_RETRY);

    a_data_together :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_fire[port] && data_open_q[port] |->
        slice_dist_rsp_o[port].rtype == RSP_DATA &&
        slice_dist_rsp_o[port].rid == data_rid_q[port]);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice lgn_slice_flow_chk #(
    .TRACKERS(TRACKERS)
) u_lgn_slice_flow_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dist_slice_req_valid_i(dist_slice_req_valid_i),
    .slice_dist_req_ready_o(slice_dist_req_ready_o),
    .dist_slice_req_i      (dist_slice_req_i),
    .slice_dist_rsp_valid_o(slice_dist_rsp_valid_o),
    .slice_dist_rsp_o      (slice_dist_rsp_o),
    .dist_slice_rsp_pop_i  (dist_slice_rsp_pop_i),
    .slice_dist_rej_room_o (slice_dist_rej_room_o),
    .slice_dist_grant_o    (slice_dist_grant_o),
    .dist_slice_claim_i    (dist_slice_claim_i),
    .ing_trk_alloc_valid   (ing_trk_alloc_valid),
    .ing_trk_alloc_trk     (ing_trk_alloc_trk),
    .ing_trk_alloc_attr    (ing_trk_alloc_attr),
    .ing_mt_alloc_gnt      (ing_mt_alloc_gnt),
    .trk_ing_free          (trk_ing_free),
    .sweep_done            (u_ingress.mt_ing_sweep_done_i),
    .mt_alloc_req          (u_ingress.mt_ing_alloc_req_i),
    .mt_alloc_open         (u_ingress.maint_ok && u_ingress.free_any),
    .retry_decided         (u_ingress.rej_push && u_ingress.rej_entry.rtype == RSP_RETRY),
    .error_decided         (u_ingress.rej_push && u_ingress.rej_entry.rtype == RSP_ERROR),
    .fire                  (u_ingress.u_credit.fire_gnt),
    .timeout_valid         (u_ingress.timeout_valid),
    .timeout_port          (u_ingress.timeout_port),
    .timeout_cls           (u_ingress.timeout_cls),
    .owed_design           (u_ingress.u_credit.owed_q),
    .rsv_design            (u_ingress.u_credit.rsv_q)
);
