// Response return: one slice arbiter and one output buffer per requester port.
module lgn_dist_rsp
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SLICES
    input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rsp_valid_i,
    input  lgn_rsp_t [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_dist_rsp_i,
    output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] dist_slice_rsp_pop_o,

    // PORTS
    output logic     [NUM_PORTS-1:0] dist_port_rsp_valid_o,
    input  logic     [NUM_PORTS-1:0] port_dist_rsp_ready_i,
    output lgn_rsp_t [NUM_PORTS-1:0] dist_port_rsp_o
);

  // Two entries per port so that the arbiters only look at registered occupancy.
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RSP_W = $bits(lgn_rsp_t);

  // PORT STATE
  logic     [NUM_PORTS-1:0]                  port_lock_q;
  logic     [NUM_PORTS-1:0][    SLICE_W-1:0] port_lock_slice_q;

  // SLICE ARBITRATION
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] port_req;
  logic     [NUM_PORTS-1:0][ NUM_SLICES-1:0] port_gnt;
  logic     [NUM_PORTS-1:0][    SLICE_W-1:0] port_gnt_idx;
  logic     [NUM_PORTS-1:0]                  port_push;
  lgn_rsp_t [NUM_PORTS-1:0]                  port_beat;

  // OUTPUT BUFFERS
  logic     [NUM_PORTS-1:0]                  port_fifo_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [NUM_PORTS-1:0][OUT_COUNT_W-1:0] port_count;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */

  // Every port picks its own slice. A slice keeps one queue per port, so it can hand
  // beats to several ports in one cycle, and a port stays with one slice until the
  // last beat of a response.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        port_req[port][slice] = slice_dist_rsp_valid_i[slice][port] && port_fifo_ready[port] &&
            (!port_lock_q[port] || port_lock_slice_q[port] == SLICE_W'(slice));
      end
    end

    lgn_rr_arb #(
        .NUM(NUM_SLICES)
    ) u_port_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (port_req[port]),
        .advance_i  (port_push[port] && port_beat[port].last),
        .gnt_o      (port_gnt[port]),
        .gnt_idx_o  (port_gnt_idx[port]),
        .gnt_valid_o(port_push[port])
    );

    // BEAT SELECT
    always_comb begin
      port_beat[port] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (port_gnt[port][slice]) begin
          port_beat[port] = port_beat[port] | slice_dist_rsp_i[slice][port];
        end
      end
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_pop
      assign dist_slice_rsp_pop_o[slice][port] = port_gnt[port][slice];
    end

    // RESPONSE LOCK
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_lock_q[port] <= 1'b0;
      end else if (port_push[port]) begin
        port_lock_q[port] <= !port_beat[port].last;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_lock_slice_q[port] <= '0;
      end else if (port_push[port]) begin
        port_lock_slice_q[port] <= port_gnt_idx[port];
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
