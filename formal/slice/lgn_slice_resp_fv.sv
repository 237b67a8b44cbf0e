// Response checks of one symbolic request of the slice in lgn_slice_fv.
module lgn_slice_resp_fv
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,  // the neighbours are free

    // DISTRIBUTOR
    input logic                           dist_slice_req_valid_i,
    input logic                           slice_dist_req_ready_o,
    input lgn_slice_req_t                 dist_slice_req_i,
    input logic           [NUM_PORTS-1:0] slice_dist_rsp_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0] slice_dist_rsp_o,
    input logic           [NUM_PORTS-1:0] dist_slice_rsp_pop_i,
    input logic           [NUM_PORTS-1:0] slice_dist_rej_valid_o,
    input lgn_rej_t       [NUM_PORTS-1:0] slice_dist_rej_o,
    input logic           [NUM_PORTS-1:0] dist_slice_rej_pop_i
);

  // SYMBOLIC REQUEST
  // The port and rid are drawn from free values until the neighbours open and held after
  // that. The anyconst attribute does not pass through read_slang, so the hold is
  // explicit. The pair is one of the PORTS * RIDS pairs that the narrowed stimulus and the
  // fixed traffic of the busy start use.
  localparam int unsigned PORTS = 2;
  localparam int unsigned RIDS = 8;
  localparam int unsigned PAIRS = PORTS * RIDS;

  logic [PORT_W-1:0] sym_port_free;  // left undriven, so free in every cycle
  logic [ RID_W-1:0] sym_rid_free;
  logic [PORT_W-1:0] sym_port;
  logic [ RID_W-1:0] sym_rid;

  always_ff @(posedge clk_i) begin
    if (!open_i) begin
      sym_port <= sym_port_free;
      sym_rid  <= sym_rid_free;
    end
  end

  // REQUEST FRAMING
  // Only a header carries the port and rid of its request.
  logic                     req_fire;
  logic                     mid_q;
  logic                     header_fire;
  logic                     header_tracked;
  logic [$clog2(PAIRS)-1:0] header_pair;
  logic                     sym_request;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_o;
  assign header_fire = req_fire && !mid_q;
  assign header_tracked = dist_slice_req_i.port < PORT_W'(PORTS) &&
      dist_slice_req_i.req.rid < RID_W'(RIDS);
  assign header_pair = {
    dist_slice_req_i.port[$clog2(PORTS)-1:0], dist_slice_req_i.req.rid[$clog2(RIDS)-1:0]
  };
  assign sym_request = dist_slice_req_valid_i && !mid_q && dist_slice_req_i.port == sym_port &&
      dist_slice_req_i.req.rid == sym_rid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= 1'b0;
    end else if (req_fire) begin
      mid_q <= !mid_q && !dist_slice_req_i.req.last;
    end
  end

  // RESPONSE TRACKING
  // For every tracked pair, open_q is set by a header and cleared when the beat with last
  // or a refusal is popped, and beats_q counts the popped beats of the open request. Only
  // the symbolic pair is checked. Every pair is followed so that the state of the symbolic
  // one is known after the fixed traffic of the busy start.
  logic     [        PAIRS-1:0]      open_q;
  logic     [        PAIRS-1:0][1:0] beats_q;
  logic     [        PAIRS-1:0]      offer;
  logic     [        PAIRS-1:0]      pop;
  lgn_rsp_t [        PAIRS-1:0]      head;
  logic     [        PAIRS-1:0]      rej_offer;
  logic     [        PAIRS-1:0]      rej_pop;
  lgn_rej_t [        PAIRS-1:0]      rej_head;
  logic     [$clog2(PAIRS)-1:0]      sym_pair;
  logic                              sym_offer;
  logic                              sym_pop;
  lgn_rsp_t                          sym_head;
  logic                              sym_rej_offer;
  logic                              sym_rej_pop;
  lgn_rej_t                          sym_rej;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      head[pair]      = slice_dist_rsp_o[pair/RIDS];
      offer[pair]     = slice_dist_rsp_valid_o[pair/RIDS] && head[pair].rid == RID_W'(pair % RIDS);
      pop[pair]       = offer[pair] && dist_slice_rsp_pop_i[pair/RIDS];
      rej_head[pair]  = slice_dist_rej_o[pair/RIDS];
      rej_offer[pair] = slice_dist_rej_valid_o[pair/RIDS] &&
          rej_head[pair].rid == RID_W'(pair % RIDS);
      rej_pop[pair]   = rej_offer[pair] && dist_slice_rej_pop_i[pair/RIDS];
    end
  end

  assign sym_pair      = {sym_port[$clog2(PORTS)-1:0], sym_rid[$clog2(RIDS)-1:0]};
  assign sym_head      = head[sym_pair];
  assign sym_offer     = offer[sym_pair];
  assign sym_pop       = pop[sym_pair];
  assign sym_rej       = rej_head[sym_pair];
  assign sym_rej_offer = rej_offer[sym_pair];
  assign sym_rej_pop   = rej_pop[sym_pair];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      beats_q <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (pop[pair]) begin
          beats_q[pair] <= beats_q[pair] + 2'd1;
          if (head[pair].last) begin
            open_q[pair] <= 1'b0;
          end
        end
        if (rej_pop[pair]) begin
          open_q[pair] <= 1'b0;
        end
        if (header_fire && header_tracked && header_pair == pair) begin
          open_q[pair]  <= 1'b1;
          beats_q[pair] <= '0;
        end
      end
    end
  end

  // ENVIRONMENT
  // The symbolic port offers a request with the symbolic rid only when the last one with
  // that pair has had its response or refusal, so every beat or refusal on that port with
  // that rid answers the open request. Other requests of the port stay free.
  always_comb begin
    if (open_i) begin
      assume (sym_port < PORT_W'(PORTS));
      assume (sym_rid < RID_W'(RIDS));
      if (open_q[sym_pair]) begin
        assume (!sym_request);
      end
    end
  end

  // PROPERTIES
  // Checks and covers start when the neighbours open, because the pair is free only from
  // then on
  always_ff @(posedge clk_i) begin
    if (open_i) begin
`ifdef LGN_FV_RESP_ONCE
      // No beat is offered while no request of the pair is open, a response has at most
      // two beats, and only the last beat of a DATA response may come without last
      if (sym_offer) begin
        assert (open_q[sym_pair]);
        assert (beats_q[sym_pair] != 2'd2 || sym_head.last);
        assert (sym_head.last || sym_head.rtype == RSP_DATA);
      end
      // A refusal answers an open request that has had no beat, is a RETRY or an ERROR,
      // and never comes beside a beat of the same request
      if (sym_rej_offer) begin
        assert (open_q[sym_pair]);
        assert (beats_q[sym_pair] == 2'd0);
        assert (sym_rej.rtype inside {RSP_RETRY, RSP_ERROR});
        assert (!sym_offer);
      end
`endif
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (open_i) begin
`ifdef LGN_FV_RESP_COVER
      cover (sym_rej_pop && sym_rej.rtype == RSP_ERROR);
      cover (sym_rej_pop && sym_rej.rtype == RSP_RETRY);
`ifdef LGN_FV_BUSY
      cover (sym_pop && sym_head.last && sym_head.rtype == RSP_DATA && beats_q[sym_pair] == 2'd1);
      cover (sym_pop && sym_head.last && sym_head.rtype == RSP_ACK);
`endif
`endif
    end
  end

endmodule

bind lgn_slice_fv lgn_slice_resp_fv u_resp_fv (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .open_i                (open),
    .dist_slice_req_valid_i(dist_req_valid),
    .slice_dist_req_ready_o(slice_dist_req_ready),
    .dist_slice_req_i      (dist_req),
    .slice_dist_rsp_valid_o(slice_dist_rsp_valid),
    .slice_dist_rsp_o      (slice_dist_rsp),
    .dist_slice_rsp_pop_i  (rsp_pop),
    .slice_dist_rej_valid_o(slice_dist_rej_valid),
    .slice_dist_rej_o      (slice_dist_rej),
    .dist_slice_rej_pop_i  (rej_pop)
);
