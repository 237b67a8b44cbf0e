// Response checks of one symbolic request of one slice, bound into lgn_slice.
module lgn_slice_resp_fv
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // DISTRIBUTOR
    input logic                           dist_slice_req_valid_i,
    input logic                           slice_dist_req_ready_o,
    input lgn_slice_req_t                 dist_slice_req_i,
    input logic           [NUM_PORTS-1:0] slice_dist_rsp_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0] slice_dist_rsp_o,
    input logic           [NUM_PORTS-1:0] dist_slice_rsp_pop_i
);

  // SYMBOLIC REQUEST
  // The port and rid are drawn from free values in the reset cycle and held after it. The
  // anyconst attribute does not pass through read_slang, so the hold is explicit.
  logic [PORT_W-1:0] sym_port_free;  // left undriven, so free in every cycle
  logic [ RID_W-1:0] sym_rid_free;
  logic [PORT_W-1:0] sym_port;
  logic [ RID_W-1:0] sym_rid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sym_port <= sym_port_free;
      sym_rid  <= sym_rid_free;
    end
  end

  // REQUEST FRAMING
  // Only a header carries the port and rid of its request.
  logic req_fire;
  logic mid_q;
  logic header_fire;
  logic sym_accept;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_o;
  assign header_fire = req_fire && !mid_q;
  assign sym_accept = header_fire && dist_slice_req_i.port == sym_port &&
      dist_slice_req_i.req.rid == sym_rid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= 1'b0;
    end else if (req_fire) begin
      mid_q <= !mid_q && !dist_slice_req_i.req.last;
    end
  end

  // RESPONSE TRACKING
  // accepted_q rises after the header of the symbolic request, beats_q counts its popped
  // response beats and done_q rises after the beat with last.
  logic       accepted_q;
  logic       done_q;
  logic [1:0] beats_q;
  logic       sym_offer;
  logic       sym_pop;
  lgn_rsp_t   sym_head;

  assign sym_head  = slice_dist_rsp_o[sym_port];
  assign sym_offer = slice_dist_rsp_valid_o[sym_port] && sym_head.rid == sym_rid;
  assign sym_pop   = sym_offer && dist_slice_rsp_pop_i[sym_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      done_q     <= 1'b0;
      beats_q    <= '0;
    end else begin
      if (sym_accept) begin
        accepted_q <= 1'b1;
      end
      if (sym_pop) begin
        beats_q <= beats_q + 2'd1;
        if (sym_head.last) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // The symbolic port sends one request with the symbolic rid, so every response beat on
  // that port with that rid answers it. Other requests of the port stay free.
  always_comb begin
    if (rst_ni && accepted_q) begin
      assume (!sym_accept);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LGN_FV_RESP_ONCE
      // No beat is offered before the request is taken or after its last beat was popped,
      // a response has at most two beats, and only the last beat of a DATA response may
      // come without last
      if (sym_offer) begin
        assert (accepted_q);
        assert (!done_q);
        assert (beats_q != 2'd2 || sym_head.last);
        assert (sym_head.last || sym_head.rtype == RSP_DATA);
      end
      assert (!done_q || accepted_q);
`endif
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LGN_FV_RESP_COVER
      cover (sym_pop && sym_head.last && sym_head.rtype == RSP_ERROR);
      cover (sym_pop && sym_head.last && sym_head.rtype == RSP_RETRY);
`endif
    end
  end

endmodule

bind lgn_slice lgn_slice_resp_fv u_resp_fv (.*);
