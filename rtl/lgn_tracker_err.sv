// Memory response error events of the trackers, one per failed read or write.
module lgn_tracker_err
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMPLETIONS
    input logic [NUM_TRK-1:0] bdone_i,      // registered B, one-hot
    input logic               bdone_err_i,
    input logic [NUM_TRK-1:0] aw_out_i,
    input logic [NUM_TRK-1:0] aw_vic_i,
    input logic [NUM_TRK-1:0] fill_i,       // fill done, one-hot
    input logic               fill_err_i,
    input logic [NUM_TRK-1:0] rd_out_i,

    // TRACKER LINES
    input logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] line_i,
    input logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] vic_line_i,

    // EVENTS
    output logic         [NUM_TRK-1:0] err_hold_o,
    output lgn_err_evt_t               trk_err_o
);

  logic [NUM_TRK-1:0] bresp_new;
  logic [NUM_TRK-1:0] rresp_new;
  logic [NUM_TRK-1:0] bresp_pend_q;
  logic [NUM_TRK-1:0] rresp_pend_q;
  logic [NUM_TRK-1:0] bresp_pend_d;
  logic [NUM_TRK-1:0] rresp_pend_d;
  logic [NUM_TRK-1:0] bresp_vic_q;  // the failed write was a write-back

  logic               bresp_cand_valid;
  logic [NUM_TRK-1:0] bresp_gnt;
  logic [  TRK_W-1:0] bresp_cand_trk;
  logic               rresp_cand_valid;
  logic [NUM_TRK-1:0] rresp_gnt;
  logic [  TRK_W-1:0] rresp_cand_trk;
  logic               take_bresp;
  logic               take_rresp;
  logic               turn_q;  // set after a BRESP event, so RRESP goes next

  logic               send_valid_q;
  logic               send_bresp_q;
  logic               send_vic_q;
  logic [  TRK_W-1:0] send_trk_q;
  logic [NUM_TRK-1:0] send_vec;

  // NEW EVENTS
  assign bresp_new = bdone_err_i ? (bdone_i & aw_out_i) : '0;
  assign rresp_new = fill_err_i ? (fill_i & rd_out_i) : '0;

  // PENDING EVENTS
  // Each tracker has at most one read and one write out, so one pending bit per tracker
  // and kind holds every event, and the AXI channels never wait for the event port.
  assign bresp_pend_d = (bresp_pend_q & ~(take_bresp ? bresp_gnt : '0)) | bresp_new;
  assign rresp_pend_d = (rresp_pend_q & ~(take_rresp ? rresp_gnt : '0)) | rresp_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_pend_q <= '0;
      rresp_pend_q <= '0;
    end else if ((bresp_new != '0) || (rresp_new != '0) || take_bresp || take_rresp) begin
      bresp_pend_q <= bresp_pend_d;
      rresp_pend_q <= rresp_pend_d;
    end
  end

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_vic
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bresp_vic_q[trk] <= 1'b0;
      end else if (bresp_new[trk]) begin
        bresp_vic_q[trk] <= aw_vic_i[trk];
      end
    end
  end

  // PICK
  lgn_rr_arb #(
      .NUM(NUM_TRK)
  ) u_bresp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bresp_pend_q),
      .advance_i  (take_bresp),
      .gnt_o      (bresp_gnt),
      .gnt_idx_o  (bresp_cand_trk),
      .gnt_valid_o(bresp_cand_valid)
  );

  lgn_rr_arb #(
      .NUM(NUM_TRK)
  ) u_rresp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rresp_pend_q),
      .advance_i  (take_rresp),
      .gnt_o      (rresp_gnt),
      .gnt_idx_o  (rresp_cand_trk),
      .gnt_valid_o(rresp_cand_valid)
  );

  assign take_bresp = bresp_cand_valid && (!rresp_cand_valid || !turn_q);
  assign take_rresp = rresp_cand_valid && !take_bresp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (take_bresp || take_rresp) begin
      turn_q <= take_bresp;
    end
  end

  // SEND REGISTER
  // The event port has no ready, so the register takes a new event every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
    end else if (send_valid_q || take_bresp || take_rresp) begin
      send_valid_q <= take_bresp || take_rresp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_bresp_q <= 1'b0;
      send_vic_q   <= 1'b0;
      send_trk_q   <= '0;
    end else if (take_bresp || take_rresp) begin
      send_bresp_q <= take_bresp;
      send_vic_q   <= take_bresp && bresp_vic_q[bresp_cand_trk];
      send_trk_q   <= take_bresp ? bresp_cand_trk : rresp_cand_trk;
    end
  end

  assign send_vec   = send_valid_q ? (NUM_TRK'(1) << send_trk_q) : '0;

  // OUTPUTS
  // A tracker with an event still to send is not released, so its line stays in place.
  assign err_hold_o = bresp_pend_q | rresp_pend_q | send_vec;

  always_comb begin
    trk_err_o = '0;
    if (send_valid_q) begin
      trk_err_o.valid = 1'b1;
      trk_err_o.code  = send_bresp_q ? ERR_AXI_BRESP : ERR_AXI_RRESP;
      trk_err_o.info  = {send_vic_q ? vic_line_i[send_trk_q] : line_i[send_trk_q], OFFSET_W'(0)};
    end
  end

endmodule
