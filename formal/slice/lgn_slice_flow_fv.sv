// Credit and tracker checks of one slice, bound into lgn_slice.
module lgn_slice_flow_fv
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
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant_o,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_i,

    // INGRESS AND TRACKERS
    input logic                ing_trk_alloc_valid,
    input logic [   TRK_W-1:0] ing_trk_alloc_trk,
    input lgn_trk_attr_t       ing_trk_alloc_attr,
    input logic                ing_mt_alloc_gnt,
    input logic [TRACKERS-1:0] trk_ing_free,
    input logic [     TRK_W:0] trk_ing_busy_read,
    input logic [     TRK_W:0] trk_ing_busy_write,
    input logic [     TRK_W:0] trk_ing_busy_maint
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned GRANT_WAIT = 3;  // cycles from the first without allocation to the port

  // REQUEST FRAMING
  // The slice takes a request as its header and, for a write of two beats, the next
  // transfer. Longer requests are cut at the distributor.
  logic           req_fire;
  logic           req_complete;
  logic           mid_q;
  lgn_slice_req_t hdr_q;
  lgn_slice_req_t header;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_o;
  assign req_complete = req_fire && (mid_q || dist_slice_req_i.req.last);
  assign header = mid_q ? hdr_q : dist_slice_req_i;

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

  logic hdr_cls;

  assign hdr_cls = header.req.opcode != OPC_READ;

  // CREDIT REFERENCE
  // Owed credits and reservations of every port and class, counted from the RETRY
  // decisions, the grants, the claims and the credited requests. A grant is counted when
  // the slice decides it, one cycle ahead of its output, so a credited request without a
  // reservation cancels only a credit that the grant does not take.
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] owed_q;
  logic [NUM_PAIRS-1:0][COUNT_W-1:0] rsv_q;
  logic [NUM_PAIRS-1:0]              fire;
  logic [NUM_PAIRS-1:0]              fire_q;
  logic [NUM_PAIRS-1:0]              grant;
  logic [NUM_PAIRS-1:0]              retry_event;
  logic [NUM_PAIRS-1:0]              use_event;
  logic [NUM_PAIRS-1:0]              cancel_event;
  logic [NUM_PAIRS-1:0]              timeout_event;
  logic                              retry_decided;
  logic                              error_decided;
  logic [$clog2(NUM_PAIRS)-1:0]      req_pair;

  // Claims
  // A reservation can be claimed from the cycle after the grant is on the slice output,
  // when the port sees its pulse, until it times out. A claim takes one of its pair when
  // any is left after a time-out of the same cycle. The claim results of a pair queue up
  // in order, and a credited request takes the oldest when it completes.
  localparam int unsigned CLAIM_DEPTH = DIST_PORT_DEPTH + 1;
  localparam int unsigned CLAIM_PTR_W = $clog2(CLAIM_DEPTH);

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

  assign retry_decided = u_ingress.rej_push && (u_ingress.rej_entry.rtype == RSP_RETRY);
  assign error_decided = u_ingress.rej_push && (u_ingress.rej_entry.rtype == RSP_ERROR);
  assign req_pair = {header.port, hdr_cls};
  assign fire = u_ingress.u_credit.fire_gnt;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      grant[pair] = slice_dist_grant_o[pair/NUM_CLASSES][pair%NUM_CLASSES];
      claim[pair] = dist_slice_claim_i[pair/NUM_CLASSES][pair%NUM_CLASSES];
      timeout_event[pair] = u_ingress.timeout_valid &&
          ({u_ingress.timeout_port, u_ingress.timeout_cls} == pair);
      claim_ok[pair] = open_q[pair] > COUNT_W'(timeout_event[pair]);
      held[pair] = (queued_q[pair] != '0) && result_q[pair][read_ptr_q[pair]];
      claim_pop[pair] = req_complete && header.req.credited && (req_pair == pair) &&
          (queued_q[pair] != '0);
      retry_event[pair] = retry_decided && (req_pair == pair) &&
          (owed_q[pair] != COUNT_W'(OWED_MAX));
      use_event[pair] = req_complete && header.req.credited && (req_pair == pair) &&
          held[pair];
      cancel_event[pair] = req_complete && header.req.credited && (req_pair == pair) &&
          !held[pair] && (owed_q[pair] > COUNT_W'(fire[pair]));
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

  // Trackers the admission rule leaves to each class
  localparam int unsigned SUM_W = COUNT_W + 4;
  logic signed [SUM_W-1:0] rsv_total[NUM_CLASSES];
  logic signed [SUM_W-1:0] pool_free;
  logic signed [SUM_W-1:0] need[NUM_CLASSES];
  logic signed [SUM_W-1:0] need_maint;
  logic        [NUM_CLASSES-1:0] class_may_take;
  logic        [NUM_CLASSES-1:0] class_owed;
  logic                          grant_due;
  logic        [3:0]             grant_wait_q;  // cycles since the first without allocation
  logic        [3:0]             overtaken_q;  // pool allocations ahead of the due grant
  logic                          pool_alloc;

  always_comb begin
    rsv_total[CLS_READ] = '0;
    rsv_total[CLS_WRITE] = '0;
    class_owed = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      rsv_total[pair%NUM_CLASSES] += SUM_W'(rsv_q[pair]);
      class_owed[pair%NUM_CLASSES] |= owed_q[pair] != '0;
    end
    pool_free = SUM_W'(TRACKERS) - SUM_W'(trk_ing_busy_read) - SUM_W'(trk_ing_busy_write) -
        SUM_W'(trk_ing_busy_maint) - rsv_total[CLS_READ] - rsv_total[CLS_WRITE];
    need[CLS_READ] = SUM_W'(CLASS_RESERVE) - SUM_W'(trk_ing_busy_read) - rsv_total[CLS_READ];
    need[CLS_WRITE] = SUM_W'(CLASS_RESERVE) - SUM_W'(trk_ing_busy_write) - rsv_total[CLS_WRITE];
    need_maint = SUM_W'(MAINT_RESERVE) - SUM_W'(trk_ing_busy_maint);
    if (need[CLS_READ] < 0) need[CLS_READ] = '0;
    if (need[CLS_WRITE] < 0) need[CLS_WRITE] = '0;
    if (need_maint < 0) need_maint = '0;
    class_may_take[CLS_READ] = pool_free > need[CLS_WRITE] + need_maint;
    class_may_take[CLS_WRITE] = pool_free > need[CLS_READ] + need_maint;
  end

  assign grant_due = |(class_owed & class_may_take);

  // An allocation that uses a reservation takes no tracker from the pool
  assign pool_alloc = ing_trk_alloc_valid && (ing_mt_alloc_gnt ||
      !(req_complete && header.req.credited && held[req_pair]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= '0;
      overtaken_q <= '0;
    end else if (grant_due && !(|grant)) begin
      if (grant_wait_q != '0 || !ing_trk_alloc_valid) begin
        grant_wait_q <= grant_wait_q + 1'b1;
      end
      if (pool_alloc && overtaken_q != '1) begin
        overtaken_q <= overtaken_q + 1'b1;
      end
    end else begin
      grant_wait_q <= '0;
      overtaken_q <= '0;
    end
  end

  // TRACKERS HELD
  // Every tracker is followed from its allocation until it has been seen busy and free
  // again, so the state is known after the fixed traffic of the busy start.
  logic [TRACKERS-1:0] trk_held_q;
  logic [TRACKERS-1:0] trk_seen_busy_q;
  logic [TRACKERS-1:0] trk_alloc;
  logic [TRACKERS-1:0] trk_alloc_bad;

  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      trk_alloc[trk] = ing_trk_alloc_valid && ing_trk_alloc_trk == TRK_W'(trk);
      trk_alloc_bad[trk] = trk_alloc[trk] && trk_held_q[trk] &&
          !(trk_seen_busy_q[trk] && trk_ing_free[trk]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_held_q <= '0;
      trk_seen_busy_q <= '0;
    end else begin
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (trk_alloc[trk]) begin
          trk_held_q[trk] <= 1'b1;
          trk_seen_busy_q[trk] <= 1'b0;
        end else if (trk_held_q[trk]) begin
          if (!trk_ing_free[trk]) begin
            trk_seen_busy_q[trk] <= 1'b1;
          end else if (trk_seen_busy_q[trk]) begin
            trk_held_q[trk] <= 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LGN_FV_FLOW_GRANT
      // A due grant is decided within two cycles of the first cycle without an
      // allocation and reaches its port a cycle later, and at most CLASS_RESERVE +
      // MAINT_RESERVE pool allocations go ahead of it
      assert (grant_wait_q < 4'(GRANT_WAIT) || (|grant) || !grant_due);
      assert (overtaken_q <= 4'(CLASS_RESERVE + MAINT_RESERVE));
`endif
`ifdef LGN_FV_FLOW_CREDIT
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        // A grant answers an owed credit, and the slice's owed count and reservations
        // follow the RETRYs, grants and credited requests
        assert (!fire[pair] || owed_q[pair] != '0);
        assert (grant[pair] == fire_q[pair]);
        assert (u_ingress.u_credit.owed_q[pair] == OWED_W'(owed_q[pair]));
        assert (u_ingress.u_credit.rsv_q[pair] == (TRK_W + 1)'(rsv_q[pair]));
      end
      // A credited request with a reservation is never retried
      if (req_complete && header.req.credited && held[req_pair]) begin
        assert (!retry_decided);
      end
      // An admitted request takes exactly one free tracker, and a tracker holds one
      // request or maintenance step at a time
      if (ing_trk_alloc_valid) begin
        assert (int'(ing_trk_alloc_trk) < TRACKERS);
      end
      if (req_complete) begin
        assert ((ing_trk_alloc_valid && !ing_mt_alloc_gnt) == !(retry_decided || error_decided));
        if (ing_trk_alloc_valid && !ing_mt_alloc_gnt) begin
          assert (ing_trk_alloc_attr.port == header.port);
          assert (ing_trk_alloc_attr.rid == header.req.rid);
        end
      end else begin
        assert (!ing_trk_alloc_valid || ing_mt_alloc_gnt);
      end
      assert (trk_alloc_bad == '0);
`endif
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LGN_FV_FLOW_GRANT
      cover (grant_wait_q != '0 && (|grant));
      cover (overtaken_q != '0 && (|grant));
`endif
`ifdef LGN_FV_FLOW_CREDIT
      cover (|grant);
      cover (req_complete && header.req.credited && held[req_pair] && ing_trk_alloc_valid);
      cover (req_complete && header.req.credited && !held[req_pair]);
      cover (|(trk_alloc & trk_seen_busy_q));
`endif
    end
  end

endmodule

bind lgn_slice lgn_slice_flow_fv #(
    .TRACKERS(TRACKERS)
) u_flow_fv (
    .*
);
