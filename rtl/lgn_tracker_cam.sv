// Address CAM over tracker line and victim entries, and the busy-way query.
module lgn_tracker_cam
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned SET_BITS = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // TRACKER ENTRIES
    input logic [TRACKERS-1:0]                  lentry_i,
    input logic [TRACKERS-1:0]                  tail_i,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] line_i,
    input logic [TRACKERS-1:0]                  vic_valid_i,
    input logic [TRACKERS-1:0]                  vic_cap_i,
    input logic [TRACKERS-1:0]                  vic_end_i,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] vic_line_i,
    input logic [TRACKERS-1:0]                  alloc_busy_i,
    input logic [TRACKERS-1:0][      WAY_W-1:0] way_i,

    // LOOKUP FROM THE TAG PIPELINE
    input  logic                           lookup_valid_i,
    input  logic         [LINE_ADDR_W-1:0] lookup_line_i,
    input  logic         [      TRK_W-1:0] lookup_trk_i,
    output lgn_cam_rsp_t                   lookup_rsp_o,

    // BUSY WAYS
    // verilator lint_off UNUSEDSIGNAL
    input  logic [LINE_ADDR_W-1:0] busy_line_i,  // only the set bits select busy ways
    // verilator lint_on UNUSEDSIGNAL
    output logic [   NUM_WAYS-1:0] busy_ways_o,
    output logic [   NUM_WAYS-1:0][TRK_W-1:0] busy_trk_o,

    // SEARCHES FOR THE OUTCOME AT T4
    input  logic [LINE_ADDR_W-1:0] out_line_i,
    input  logic [LINE_ADDR_W-1:0] out_victim_line_i,
    input  logic [      TRK_W-1:0] out_trk_i,
    input  logic [      TRK_W-1:0] out_link_i,
    input  logic                   pend_victim_i,       // victim of the outcome in T5
    input  logic [LINE_ADDR_W-1:0] pend_victim_line_i,
    input  logic [      TRK_W-1:0] pend_trk_i,
    output logic                   link_vic_ok_o,
    output logic                   order_hit_o,
    output logic [      TRK_W-1:0] order_trk_o,
    output logic                   vic_order_hit_o,
    output logic [      TRK_W-1:0] vic_order_trk_o,
    input  logic [   TRACKERS-1:0] vic_wait_i
);

  logic                                         lookup_valid_q;
  logic         [LINE_ADDR_W-1:0]               lookup_line_q;
  logic         [      TRK_W-1:0]               lookup_trk_q;
  logic         [   TRACKERS-1:0]               line_match;
  logic         [   TRACKERS-1:0]               tail_match;
  logic         [   TRACKERS-1:0]               vic_match;
  logic         [   TRACKERS-1:0]               order_match;
  logic         [   TRACKERS-1:0]               order_newest;
  logic         [   TRACKERS-1:0]               vic_order_match;
  logic         [   TRACKERS-1:0]               vic_order_newest;
  logic         [   TRACKERS-1:0]               vic_newest;
  logic                                         pend_order;
  logic                                         pend_vic_order;
  logic         [   TRACKERS-1:0]               busy_hit;
  logic         [   NUM_WAYS-1:0][TRACKERS-1:0] way_holders;
  lgn_cam_rsp_t                                 rsp_d;
  lgn_cam_rsp_t                                 rsp_q;

  // Index of a one-hot vector as an OR of the set positions, which stays a shallow tree.
  function automatic logic [TRK_W-1:0] onehot_index(input logic [TRACKERS-1:0] vec);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      index |= vec[trk] ? TRK_W'(trk) : '0;
    end
    return index;
  endfunction

  // T0 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_line_q <= '0;
      lookup_trk_q  <= '0;
    end else if (lookup_valid_i) begin
      lookup_line_q <= lookup_line_i;
      lookup_trk_q  <= lookup_trk_i;
    end
  end

  // T1 COMPARE
  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      line_match[trk] = lentry_i[trk] && (line_i[trk] == lookup_line_q);
      tail_match[trk] = line_match[trk] && tail_i[trk];
      vic_match[trk] = vic_valid_i[trk] && (vic_line_i[trk] == lookup_line_q) &&
          (TRK_W'(trk) != lookup_trk_q);
    end
  end

  // Two write-backs of one line can overlap when a cleaned line is written and evicted
  // before the first one completes. The newer one waits, and it holds the current data.
  assign vic_newest = ((vic_match & vic_wait_i) != '0) ? (vic_match & vic_wait_i) : vic_match;

  // A tracker that holds an entry for its own line heads that chain, so its reissue
  // must not park behind the trackers queued after it.
  always_comb begin
    rsp_d = '0;
    rsp_d.line_hit = (tail_match != '0) && !trk_bit(NUM_TRK'(line_match), lookup_trk_q);
    rsp_d.line_tail = onehot_index(tail_match);
    rsp_d.victim_hit = vic_match != '0;
    rsp_d.victim_trk = onehot_index(vic_newest);
    rsp_d.victim_captured = (vic_newest & vic_cap_i) != '0;
    rsp_d.own_entry = trk_bit(NUM_TRK'(line_match), lookup_trk_q);
  end

  // T2 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (lookup_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign lookup_rsp_o = rsp_q;

  // BUSY WAYS
  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      busy_hit[trk] = alloc_busy_i[trk] && (line_i[trk][SET_BITS-1:0] == busy_line_i[SET_BITS-1:0]);
      for (int way = 0; way < NUM_WAYS; way++) begin
        way_holders[way][trk] = busy_hit[trk] && (way_i[trk] == WAY_W'(way));
      end
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      busy_ways_o[way] = way_holders[way] != '0;
      busy_trk_o[way]  = onehot_index(way_holders[way]);
    end
  end

  // SEARCHES FOR THE OUTCOME
  // Victim entries that the registered B reaches in this cycle are left out, and the
  // victim of the outcome in T5, which is not in the entries yet, is added as the newest.
  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      order_match[trk] = vic_valid_i[trk] && !vic_end_i[trk] && (vic_line_i[trk] == out_line_i);
      vic_order_match[trk] = vic_valid_i[trk] && !vic_end_i[trk] &&
          (vic_line_i[trk] == out_victim_line_i) && (TRK_W'(trk) != out_trk_i);
    end
  end

  assign pend_order = pend_victim_i && (pend_victim_line_i == out_line_i);
  assign pend_vic_order = pend_victim_i && (pend_victim_line_i == out_victim_line_i) &&
      (pend_trk_i != out_trk_i);

  // Of two overlapping write-backs of one line, the newer one waits for the older one
  assign order_newest = ((order_match & vic_wait_i) != '0) ? (order_match & vic_wait_i) :
      order_match;
  assign vic_order_newest = ((vic_order_match & vic_wait_i) != '0) ?
      (vic_order_match & vic_wait_i) : vic_order_match;

  assign link_vic_ok_o = trk_bit(
      NUM_TRK'(order_match), out_link_i
  ) || (pend_order && (pend_trk_i == out_link_i));
  assign order_hit_o = pend_order || (order_match != '0);
  assign order_trk_o = pend_order ? pend_trk_i : onehot_index(order_newest);
  assign vic_order_hit_o = pend_vic_order || (vic_order_match != '0);
  assign vic_order_trk_o = pend_vic_order ? pend_trk_i : onehot_index(vic_order_newest);

endmodule
