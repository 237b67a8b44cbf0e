// Memory response error events of the trackers, one per failed read or write.
module lgn_tracker_err
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // COMPLETIONS
    input logic [TRACKERS-1:0] bdone_i,      // registered B, one-hot
    input logic                bdone_err_i,
    input logic [TRACKERS-1:0] aw_out_i,
    input logic [TRACKERS-1:0] aw_vic_i,
    input logic [TRACKERS-1:0] fill_i,       // fill done, one-hot
    input logic                fill_err_i,
    input logic [TRACKERS-1:0] rd_out_i,

    // TRACKER LINES
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] line_i,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] vic_line_i,

    // EVENTS
    output logic         [TRACKERS-1:0] err_hold_o,
    output lgn_err_evt_t                trk_err_o
);

  logic         [   TRACKERS-1:0] bresp_new;
  logic         [   TRACKERS-1:0] rresp_new;
  logic         [   TRACKERS-1:0] bresp_pend_q;  // one-hot, line read in the next cycle
  logic         [   TRACKERS-1:0] rresp_pend_q;
  logic                           bresp_vic_q;  // the failed write was a write-back
  logic                           bresp_any;
  logic                           rresp_any;
  logic         [LINE_ADDR_W-1:0] bresp_line;
  logic         [LINE_ADDR_W-1:0] rresp_line;
  lgn_err_evt_t                   event_d;

  // NEW EVENTS
  // The AXI master passes at most one B a cycle and the line buffer at most one fill done,
  // so a cycle holds at most one event of each kind.
  assign bresp_new = bdone_err_i ? (bdone_i & aw_out_i) : '0;
  assign rresp_new = fill_err_i ? (fill_i & rd_out_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_pend_q <= '0;
      rresp_pend_q <= '0;
      bresp_vic_q  <= 1'b0;
    end else if ((bresp_new != '0) || (rresp_new != '0) || bresp_any || rresp_any) begin
      bresp_pend_q <= bresp_new;
      rresp_pend_q <= rresp_new;
      bresp_vic_q  <= (bresp_new & aw_vic_i) != '0;
    end
  end

  assign bresp_any = bresp_pend_q != '0;
  assign rresp_any = rresp_pend_q != '0;

  // LINE OF EACH EVENT
  // The tracker is held for this cycle, so its line is still in place.
  always_comb begin
    bresp_line = '0;
    rresp_line = '0;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      bresp_line |= {LINE_ADDR_W{bresp_pend_q[trk]}} &
          (bresp_vic_q ? vic_line_i[trk] : line_i[trk]);
      rresp_line |= {LINE_ADDR_W{rresp_pend_q[trk]}} & line_i[trk];
    end
  end

  // ONE EVENT A CYCLE
  // Both kinds go to the uncorrectable record, so a BRESP and an RRESP of one cycle leave
  // as one event with one extra, and the BRESP is the one captured.
  always_comb begin
    event_d = '0;
    if (bresp_any || rresp_any) begin
      event_d.valid = 1'b1;
      event_d.code  = bresp_any ? ERR_AXI_BRESP : ERR_AXI_RRESP;
      event_d.info  = {bresp_any ? bresp_line : rresp_line, OFFSET_W'(0)};
      event_d.extra = ERR_EXTRA_W'(bresp_any && rresp_any);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_err_o <= '0;
    end else if (event_d.valid || trk_err_o.valid) begin
      trk_err_o <= event_d;
    end
  end

  // OUTPUTS
  assign err_hold_o = bresp_pend_q | rresp_pend_q;

endmodule
