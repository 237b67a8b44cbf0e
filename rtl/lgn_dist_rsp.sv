// Response return: slice arbiters and one output buffer per requester port.
module lgn_dist_rsp
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SLICES
    input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rsp_valid_i,
    input  lgn_rsp_t [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rsp_i,
    output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] dist_slice_rsp_pop_o,
    input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rej_valid_i,
    input  lgn_rej_t [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rej_i,
    output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] dist_slice_rej_pop_o,

    // PORTS
    output logic     [NUM_PORTS-1:0] dist_port_rsp_valid_o,
    input  logic     [NUM_PORTS-1:0] port_dist_rsp_ready_i,
    output lgn_rsp_t [NUM_PORTS-1:0] dist_port_rsp_o
);

  // Two entries per port so that the arbiters only look at registered occupancy.
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RSP_W = $bits(lgn_rsp_t);
  // Refusals in a row before a waiting data response has a turn
  localparam int unsigned REJ_RUN = 4;
  localparam int unsigned REJ_RUN_W = $clog2(REJ_RUN + 1);

  // PORT STATE
  logic     [NUM_PORTS-1:0]                  port_lock_q;
  logic     [NUM_PORTS-1:0][    SLICE_W-1:0] port_lock_slice_q;
  logic     [NUM_PORTS-1:0][  REJ_RUN_W-1:0] port_rej_run_q;

  // DATA LANE
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] data_req;
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] data_gnt;
  logic     [NUM_PORTS-1:0][    SLICE_W-1:0] data_gnt_idx;
  logic     [NUM_PORTS-1:0]                  data_any;
  logic     [NUM_PORTS-1:0]                  data_push;
  lgn_rsp_t [NUM_PORTS-1:0]                  data_beat;

  // REFUSAL LANE
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] rej_req;
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] rej_gnt;
  logic     [NUM_PORTS-1:0][    SLICE_W-1:0] rej_gnt_idx;
  logic     [NUM_PORTS-1:0]                  rej_any;
  logic     [NUM_PORTS-1:0]                  rej_take;
  lgn_rej_t [NUM_PORTS-1:0]                  rej_entry;
  lgn_rsp_t [NUM_PORTS-1:0]                  rej_beat;

  // OUTPUT BUFFERS
  logic     [NUM_PORTS-1:0]                  port_fifo_ready;
  logic     [NUM_PORTS-1:0]                  port_push;
  lgn_rsp_t [NUM_PORTS-1:0]                  port_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [NUM_PORTS-1:0][OUT_COUNT_W-1:0] port_count;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */

  // Every port picks its own slices. A slice keeps one response queue and one refusal queue
  // per port, so it can hand beats to several ports in one cycle, and a port stays with one
  // slice until the last beat of a response. Between responses a refusal goes first. After
  // REJ_RUN refusals in a row a waiting data response has a turn, which keeps a stream of
  // refusals from holding the port's data back for good.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        data_req[port][slice] = slice_dist_rsp_valid_i[slice][port] && port_fifo_ready[port] &&
            (!port_lock_q[port] || port_lock_slice_q[port] == SLICE_W'(slice));
        rej_req[port][slice] = slice_dist_rej_valid_i[slice][port] && port_fifo_ready[port] &&
            !port_lock_q[port];
      end
    end

    lgn_rr_arb #(
        .NUM(NUM_SLICES)
    ) u_data_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (data_req[port]),
        .advance_i  (data_push[port] && data_beat[port].last),
        .gnt_o      (data_gnt[port]),
        .gnt_idx_o  (data_gnt_idx[port]),
        .gnt_valid_o(data_any[port])
    );

    lgn_rr_arb #(
        .NUM(NUM_SLICES)
    ) u_rej_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rej_req[port]),
        .advance_i  (rej_take[port]),
        .gnt_o      (rej_gnt[port]),
        .gnt_idx_o  (rej_gnt_idx[port]),
        .gnt_valid_o(rej_any[port])
    );

    // LANE CHOICE
    assign rej_take[port] = rej_any[port] &&
        !(data_any[port] && port_rej_run_q[port] == REJ_RUN_W'(REJ_RUN));
    assign data_push[port] = data_any[port] && !rej_take[port];
    assign port_push[port] = rej_take[port] || data_push[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_rej_run_q[port] <= '0;
      end else if (data_push[port]) begin
        port_rej_run_q[port] <= '0;
      end else if (rej_take[port] && port_rej_run_q[port] != REJ_RUN_W'(REJ_RUN)) begin
        port_rej_run_q[port] <= port_rej_run_q[port] + 1'b1;
      end
    end

    // BEAT SELECT
    always_comb begin
      data_beat[port] = '0;
      rej_entry[port] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (data_gnt[port][slice]) begin
          data_beat[port] = data_beat[port] | slice_dist_rsp_i[slice][port];
        end
        if (rej_gnt[port][slice]) begin
          rej_entry[port] = rej_entry[port] | slice_dist_rej_i[slice][port];
        end
      end
    end

    always_comb begin
      rej_beat[port] = '0;
      rej_beat[port].rtype = rej_entry[port].rtype;
      rej_beat[port].rid = rej_entry[port].rid;
      rej_beat[port].last = 1'b1;
      rej_beat[port].slice = rej_gnt_idx[port];
      rej_beat[port].cls = rej_entry[port].cls;
    end

    assign port_beat[port] = rej_take[port] ? rej_beat[port] : data_beat[port];

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_pop
      assign dist_slice_rsp_pop_o[slice][port] = data_gnt[port][slice] && !rej_take[port];
      assign dist_slice_rej_pop_o[slice][port] = rej_gnt[port][slice] && rej_take[port];
    end

    // RESPONSE LOCK
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_lock_q[port] <= 1'b0;
      end else if (data_push[port]) begin
        port_lock_q[port] <= !data_beat[port].last;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_lock_slice_q[port] <= '0;
      end else if (data_push[port]) begin
        port_lock_slice_q[port] <= data_gnt_idx[port];
      end
    end

    // OUTPUT BUFFER
    lgn_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (port_push[port]),
        .in_ready_o (port_fifo_ready[port]),
        .in_data_i  (port_beat[port]),
        .out_valid_o(dist_port_rsp_valid_o[port]),
        .out_ready_i(port_dist_rsp_ready_i[port]),
        .out_data_o (dist_port_rsp_o[port]),
        .count_o    (port_count[port])
    );
  end

endmodule
