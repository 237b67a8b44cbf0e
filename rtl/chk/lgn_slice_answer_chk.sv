// Assertions that every request taken by a slice is answered once and within the response bound.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_answer_chk
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // DISTRIBUTOR
    input logic                           dist_slice_req_valid_i,
    input logic                           slice_dist_req_ready_o,
    input lgn_slice_req_t                 dist_slice_req_i,
    input logic           [NUM_PORTS-1:0] slice_dist_rsp_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0] slice_dist_rsp_o,
    input logic           [NUM_PORTS-1:0] dist_slice_rsp_pop_i,
    input logic           [NUM_PORTS-1:0] slice_dist_rej_valid_o,
    input lgn_rej_t       [NUM_PORTS-1:0] slice_dist_rej_o,
    input logic           [NUM_PORTS-1:0] dist_slice_rej_pop_i,

    // AXI4 MEMORY
    input logic        slice_mem_ar_valid_o,
    input logic        mem_slice_ar_ready_i,
    input lgn_axi_ax_t slice_mem_ar_o,
    input logic        slice_mem_aw_valid_o,
    input logic        mem_slice_aw_ready_i,
    input lgn_axi_ax_t slice_mem_aw_o,
    input logic        mem_slice_r_valid_i,
    input logic        slice_mem_r_ready_o,
    input lgn_axi_r_t  mem_slice_r_i,
    input logic        mem_slice_b_valid_i,
    input logic        slice_mem_b_ready_o,
    input lgn_axi_b_t  mem_slice_b_i
);

  localparam int unsigned NUM_RIDS = 1 << RID_W;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OPEN_W = 8;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned BOUND_W = 48;

  // REQUEST FRAMING
  // Only a header carries the port and rid of its request.
  logic req_fire;
  logic mid_q;
  logic header_fire;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_o;
  assign header_fire = req_fire && !mid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= 1'b0;
    end else if (req_fire) begin
      mid_q <= !mid_q && !dist_slice_req_i.req.last;
    end
  end

  // TIME
  // cycle_q counts every cycle and live_q only those in which no port of the slice leaves
  // an offered beat or refusal in its queue, so a wait in live cycles leaves out the stall
  // term.
  logic [TIME_W-1:0] cycle_q;
  logic [TIME_W-1:0] live_q;
  logic              stalled;

  assign stalled = |(slice_dist_rsp_valid_o & ~dist_slice_rsp_pop_i) ||
      |(slice_dist_rej_valid_o & ~dist_slice_rej_pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      live_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (!stalled) begin
        live_q <= live_q + 1'b1;
      end
    end
  end

  // MEMORY LATENCY
  // Each transaction is timed from the first cycle of its AR or AW valid to its second R
  // beat or its B. Beats and responses ahead of the handshake are stray and not counted.
  // mem_latency is the longest such time seen so far, counting the
  // transactions still open, so it never exceeds the memory's own bound.
  logic [NUM_IDS-1:0]             rd_open_q;
  logic [NUM_IDS-1:0]             rd_sent_q;  // AR handshake done
  logic [NUM_IDS-1:0]             rd_beat_q;  // first R beat taken
  logic [NUM_IDS-1:0][TIME_W-1:0] rd_start_q;
  logic [NUM_IDS-1:0]             wr_open_q;
  logic [NUM_IDS-1:0]             wr_sent_q;  // AW handshake done
  logic [NUM_IDS-1:0][TIME_W-1:0] wr_start_q;
  logic [TIME_W-1:0]              mem_done_max_q;
  logic [TIME_W-1:0]              mem_latency;
  logic                           r_fire;
  logic                           b_fire;

  assign r_fire = mem_slice_r_valid_i && slice_mem_r_ready_o;
  assign b_fire = mem_slice_b_valid_i && slice_mem_b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q      <= '0;
      rd_sent_q      <= '0;
      rd_beat_q      <= '0;
      rd_start_q     <= '0;
      wr_open_q      <= '0;
      wr_sent_q      <= '0;
      wr_start_q     <= '0;
      mem_done_max_q <= '0;
    end else begin
      if (slice_mem_ar_valid_o && !rd_open_q[slice_mem_ar_o.id]) begin
        rd_open_q[slice_mem_ar_o.id]  <= 1'b1;
        rd_start_q[slice_mem_ar_o.id] <= cycle_q;
      end
      if (slice_mem_ar_valid_o && mem_slice_ar_ready_i) begin
        rd_sent_q[slice_mem_ar_o.id] <= 1'b1;
      end
      if (r_fire && rd_sent_q[mem_slice_r_i.id]) begin
        rd_beat_q[mem_slice_r_i.id] <= !rd_beat_q[mem_slice_r_i.id];
        if (rd_beat_q[mem_slice_r_i.id]) begin
          rd_open_q[mem_slice_r_i.id] <= 1'b0;
          rd_sent_q[mem_slice_r_i.id] <= 1'b0;
          if (cycle_q - rd_start_q[mem_slice_r_i.id] > mem_done_max_q) begin
            mem_done_max_q <= cycle_q - rd_start_q[mem_slice_r_i.id];
          end
        end
      end
      if (slice_mem_aw_valid_o && !wr_open_q[slice_mem_aw_o.id]) begin
        wr_open_q[slice_mem_aw_o.id]  <= 1'b1;
        wr_start_q[slice_mem_aw_o.id] <= cycle_q;
      end
      if (slice_mem_aw_valid_o && mem_slice_aw_ready_i) begin
        wr_sent_q[slice_mem_aw_o.id] <= 1'b1;
      end
      if (b_fire && wr_sent_q[mem_slice_b_i.id]) begin
        wr_open_q[mem_slice_b_i.id] <= 1'b0;
        wr_sent_q[mem_slice_b_i.id] <= 1'b0;
        if (cycle_q - wr_start_q[mem_slice_b_i.id] > mem_done_max_q) begin
          mem_done_max_q <= cycle_q - wr_start_q[mem_slice_b_i.id];
        end
      end
    end
  end

  always_comb begin
    mem_latency = mem_done_max_q;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (rd_open_q[id] && cycle_q - rd_start_q[id] > mem_latency) begin
        mem_latency = cycle_q - rd_start_q[id];
      end
      if (wr_open_q[id] && cycle_q - wr_start_q[id] > mem_latency) begin
        mem_latency = cycle_q - wr_start_q[id];
      end
    end
  end

  // OPEN REQUESTS
  // open_q counts the requests of each port and rid that have no response yet. since_q
  // holds the live time at which the oldest of them was surely open: the header of the
  // first, or the last response of the pair while others stayed open. Every request open
  // just after that time is still open, so no response may come later than the bound
  // after it.
  logic [OPEN_W-1:0] open_q [NUM_PORTS][NUM_RIDS];
  logic [TIME_W-1:0] since_q[NUM_PORTS][NUM_RIDS];

  logic [NUM_PORTS-1:0]                 data_fire;
  logic [NUM_PORTS-1:0]                 rej_fire;
  logic [NUM_PORTS-1:0][   RID_W-1:0] rsp_rid;
  logic [NUM_PORTS-1:0]                 rsp_done;
  logic [NUM_PORTS-1:0][  OPEN_W-1:0] open_rsp;
  logic [NUM_PORTS-1:0][  TIME_W-1:0] wait_rsp;
  logic [  OPEN_W-1:0]                  open_req;
  logic [ BOUND_W-1:0]                  bound;

  assign bound = BOUND_W'(TRACKERS) * (BOUND_W'(mem_latency) * 2 + BOUND_W'(128));
  assign open_req = open_q[dist_slice_req_i.port][dist_slice_req_i.req.rid];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp
    assign data_fire[port] = slice_dist_rsp_valid_o[port] && dist_slice_rsp_pop_i[port];
    assign rej_fire[port] = slice_dist_rej_valid_o[port] && dist_slice_rej_pop_i[port];
    assign rsp_rid[port] = rej_fire[port] ? slice_dist_rej_o[port].rid : slice_dist_rsp_o[port].rid;
    assign rsp_done[port] = rej_fire[port] || (data_fire[port] && slice_dist_rsp_o[port].last);
    assign open_rsp[port] = open_q[port][rsp_rid[port]];
    assign wait_rsp[port] = live_q - since_q[port][rsp_rid[port]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int rid = 0; rid < NUM_RIDS; rid++) begin
          open_q[port][rid]  <= '0;
          since_q[port][rid] <= '0;
        end
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_done[port] && open_rsp[port] != '0) begin
          open_q[port][rsp_rid[port]]  <= open_rsp[port] - 1'b1;
          since_q[port][rsp_rid[port]] <= live_q;
        end
      end
      // A header that meets a response of its own pair in one cycle leaves the count as
      // it was, and the response then answers an older request.
      if (header_fire) begin
        if (rsp_done[dist_slice_req_i.port] &&
            rsp_rid[dist_slice_req_i.port] == dist_slice_req_i.req.rid &&
            open_req != '0) begin
          open_q[dist_slice_req_i.port][dist_slice_req_i.req.rid] <= open_req;
        end else begin
          open_q[dist_slice_req_i.port][dist_slice_req_i.req.rid] <= open_req + 1'b1;
        end
        if (open_req == '0) begin
          since_q[dist_slice_req_i.port][dist_slice_req_i.req.rid] <= live_q;
        end
      end
    end
  end

  // PROPERTIES
  a_open_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_fire |-> open_req != '1);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // Every beat answers a request of its port and rid that has no response yet
    a_no_phantom :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slice_dist_rsp_valid_o[port] |-> open_q[port][slice_dist_rsp_o[port].rid] != '0);

    a_no_phantom_rej :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slice_dist_rej_valid_o[port] |-> open_q[port][slice_dist_rej_o[port].rid] != '0);

    // The distributor takes one response or refusal of a port a cycle
    a_one_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(data_fire[port] && rej_fire[port]));

    // T = N * (2 * L + 128) + S, with S left out of the live time
    a_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_done[port] && open_rsp[port] != '0 |-> BOUND_W'(wait_rsp[port]) <= bound);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice lgn_slice_answer_chk #(
    .TRACKERS(TRACKERS)
) u_lgn_slice_answer_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dist_slice_req_valid_i(dist_slice_req_valid_i),
    .slice_dist_req_ready_o(slice_dist_req_ready_o),
    .dist_slice_req_i      (dist_slice_req_i),
    .slice_dist_rsp_valid_o(slice_dist_rsp_valid_o),
    .slice_dist_rsp_o      (slice_dist_rsp_o),
    .dist_slice_rsp_pop_i  (dist_slice_rsp_pop_i),
    .slice_dist_rej_valid_o(slice_dist_rej_valid_o),
    .slice_dist_rej_o      (slice_dist_rej_o),
    .dist_slice_rej_pop_i  (dist_slice_rej_pop_i),
    .slice_mem_ar_valid_o  (slice_mem_ar_valid_o),
    .mem_slice_ar_ready_i  (mem_slice_ar_ready_i),
    .slice_mem_ar_o        (slice_mem_ar_o),
    .slice_mem_aw_valid_o  (slice_mem_aw_valid_o),
    .mem_slice_aw_ready_i  (mem_slice_aw_ready_i),
    .slice_mem_aw_o        (slice_mem_aw_o),
    .mem_slice_r_valid_i   (mem_slice_r_valid_i),
    .slice_mem_r_ready_o   (slice_mem_r_ready_o),
    .mem_slice_r_i         (mem_slice_r_i),
    .mem_slice_b_valid_i   (mem_slice_b_valid_i),
    .slice_mem_b_ready_o   (slice_mem_b_ready_o),
    .mem_slice_b_i         (mem_slice_b_i)
);
