// Distributor between the requester ports and the eight slices.
module lgn_dist
  import lgn_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

    // REQUESTER PORTS
    input  logic     [NUM_PORTS-1:0]              port_dist_req_valid_i,
    output logic     [NUM_PORTS-1:0]              dist_port_req_ready_o,
    input  lgn_req_t [NUM_PORTS-1:0]              port_dist_req_i,
    output logic     [NUM_PORTS-1:0]              dist_port_rsp_valid_o,
    input  logic     [NUM_PORTS-1:0]              port_dist_rsp_ready_i,
    output lgn_rsp_t [NUM_PORTS-1:0]              dist_port_rsp_o,
    output logic     [NUM_PORTS-1:0][GRANT_W-1:0] dist_port_grant_o,

    // SLICES
    output logic           [NUM_SLICES-1:0]                                 dist_slice_req_valid_o,
    input  logic           [NUM_SLICES-1:0]                                 slice_dist_req_ready_i,
    output lgn_slice_req_t [NUM_SLICES-1:0]                                 dist_slice_req_o,
    input  logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rsp_valid_i,
    input  lgn_rsp_t       [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rsp_i,
    output logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  dist_slice_rsp_pop_o,
    input  logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rej_valid_i,
    input  lgn_rej_t       [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rej_i,
    output logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  dist_slice_rej_pop_o,
    input  logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rej_room_i,
    input  logic           [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant_i,
    output logic           [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_o,
    input  logic           [NUM_SLICES-1:0]                                 slice_dist_sweep_done_i
);

  // Three entries let a two-beat request sit complete behind the head while the next
  // request streams in, so the registered ready never costs a bubble.
  localparam int unsigned PORT_DEPTH = DIST_PORT_DEPTH;
  localparam int unsigned PORT_COUNT_W = $clog2(PORT_DEPTH + 1);

  typedef enum logic [1:0] {
    FRAME_HEADER = 2'd0,
    FRAME_SECOND = 2'd1,
    FRAME_DROP   = 2'd2
  } frame_e;

  typedef struct packed {
    lgn_req_t req;
    logic [SLICE_W-1:0] slice;
    logic first;
    logic final_beat;  // the last transfer that goes to the slice
  } port_entry_t;

  localparam int unsigned PORT_ENTRY_W = $bits(port_entry_t);

  logic                                               swept_q;

  // PORT BUFFERS
  logic            [ NUM_PORTS-1:0]                   port_fifo_ready;
  logic            [ NUM_PORTS-1:0]                   port_push;
  port_entry_t     [ NUM_PORTS-1:0]                   port_push_entry;
  logic            [ NUM_PORTS-1:0]                   port_head_valid;
  port_entry_t     [ NUM_PORTS-1:0]                   port_head;
  logic            [ NUM_PORTS-1:0][PORT_COUNT_W-1:0] port_count;
  logic            [ NUM_PORTS-1:0]                   port_head_go;
  logic            [ NUM_PORTS-1:0]                   port_pop;
  frame_e          [ NUM_PORTS-1:0]                   port_frame_q;
  frame_e          [ NUM_PORTS-1:0]                   port_frame_next;
  logic            [ NUM_PORTS-1:0]                   port_accept;
  logic            [ NUM_PORTS-1:0][     SLICE_W-1:0] port_slice_q;
  lgn_req_decode_t [ NUM_PORTS-1:0]                   port_head_decode;

  // SLICE ARBITRATION
  logic            [NUM_SLICES-1:0][   NUM_PORTS-1:0] slice_req;
  logic            [NUM_SLICES-1:0][   NUM_PORTS-1:0] slice_arb_gnt;
  logic            [NUM_SLICES-1:0][      PORT_W-1:0] slice_arb_idx;
  logic            [NUM_SLICES-1:0]                   slice_arb_valid;
  logic            [NUM_SLICES-1:0][   NUM_PORTS-1:0] slice_gnt;
  logic            [NUM_SLICES-1:0]                   slice_gnt_valid;
  logic            [NUM_SLICES-1:0][      PORT_W-1:0] slice_gnt_port;
  logic            [NUM_SLICES-1:0]                   slice_load;
  logic            [NUM_SLICES-1:0]                   slice_take;
  logic            [NUM_SLICES-1:0]                   slice_lock_q;
  logic            [NUM_SLICES-1:0][      PORT_W-1:0] slice_lock_port_q;
  port_entry_t     [NUM_SLICES-1:0]                   slice_entry;
  lgn_req_decode_t [NUM_SLICES-1:0]                   slice_decode;
  logic            [NUM_SLICES-1:0]                   slice_out_valid_q;
  lgn_slice_req_t  [NUM_SLICES-1:0]                   slice_out_q;

  // SWEEP GATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= 1'b0;
    end else begin
      swept_q <= &slice_dist_sweep_done_i;
    end
  end

  // PORT FRAMING
  // The first two transfers of a request go to its slice, which checks the count, and the
  // rest are accepted and dropped here up to last. Every transfer carries the slice that
  // the hash of its header picked.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign dist_port_req_ready_o[port] = swept_q &&
        (port_fifo_ready[port] || (port_frame_q[port] == FRAME_DROP));
    assign port_accept[port] = port_dist_req_valid_i[port] && dist_port_req_ready_o[port];
    assign port_push[port] = port_accept[port] && (port_frame_q[port] != FRAME_DROP);

    always_comb begin
      port_push_entry[port] = '0;
      port_push_entry[port].req = port_dist_req_i[port];
      port_push_entry[port].first = port_frame_q[port] == FRAME_HEADER;
      port_push_entry[port].final_beat = port_dist_req_i[port].last ||
          (port_frame_q[port] == FRAME_SECOND);
      port_push_entry[port].slice = port_push_entry[port].first ?
          slice_of_addr(port_dist_req_i[port].addr) : port_slice_q[port];
    end

    always_comb begin
      if (port_dist_req_i[port].last) begin
        port_frame_next[port] = FRAME_HEADER;
      end else if (port_frame_q[port] == FRAME_HEADER) begin
        port_frame_next[port] = FRAME_SECOND;
      end else begin
        port_frame_next[port] = FRAME_DROP;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_frame_q[port] <= FRAME_HEADER;
      end else if (port_accept[port]) begin
        port_frame_q[port] <= port_frame_next[port];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_slice_q[port] <= '0;
      end else if (port_push[port] && port_push_entry[port].first) begin
        port_slice_q[port] <= port_push_entry[port].slice;
      end
    end

    lgn_fifo #(
        .WIDTH(PORT_ENTRY_W),
        .DEPTH(PORT_DEPTH)
    ) u_port_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (port_push[port]),
        .in_ready_o (port_fifo_ready[port]),
        .in_data_i  (port_push_entry[port]),
        .out_valid_o(port_head_valid[port]),
        .out_ready_i(port_pop[port]),
        .out_data_o (port_head[port]),
        .count_o    (port_count[port])
    );

    // A header competes only once its whole request is buffered, so a stalled port never
    // holds a slice between two beats.
    assign port_head_go[port] = port_head_valid[port] &&
        (!port_head[port].first || port_head[port].final_beat || (port_count[port] >= 2));

    assign port_head_decode[port] = decode_of_header(
        port_head[port].req.addr[OFFSET_W-1:0],
        port_head[port].req.len,
        port_head[port].req.opcode,
        port_head[port].req.part
    );

    always_comb begin
      port_pop[port] = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        port_pop[port] |= slice_take[slice] && slice_gnt[slice][port];
      end
    end
  end

  // SLICE ARBITRATION
  // A header competes only while the slice has room to refuse it, so one port's refusals
  // never hold the slice's requests of the other ports.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        slice_req[slice][port] = port_head_go[port] && port_head[port].first &&
            (port_head[port].slice == SLICE_W'(slice)) && slice_dist_rej_room_i[slice][port];
      end
    end

    lgn_rr_arb #(
        .NUM(NUM_PORTS)
    ) u_slice_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (slice_req[slice]),
        .advance_i  (slice_take[slice] && !slice_lock_q[slice]),
        .gnt_o      (slice_arb_gnt[slice]),
        .gnt_idx_o  (slice_arb_idx[slice]),
        .gnt_valid_o(slice_arb_valid[slice])
    );

    // The second beat of a request follows its header without arbitration.
    always_comb begin
      if (slice_lock_q[slice]) begin
        slice_gnt[slice] = '0;
        slice_gnt[slice][slice_lock_port_q[slice]] = port_head_go[slice_lock_port_q[slice]];
        slice_gnt_valid[slice] = port_head_go[slice_lock_port_q[slice]];
        slice_gnt_port[slice] = slice_lock_port_q[slice];
      end else begin
        slice_gnt[slice] = slice_arb_gnt[slice];
        slice_gnt_valid[slice] = slice_arb_valid[slice];
        slice_gnt_port[slice] = slice_arb_idx[slice];
      end
    end

    assign slice_load[slice] = !slice_out_valid_q[slice] || slice_dist_req_ready_i[slice];
    assign slice_take[slice] = slice_load[slice] && slice_gnt_valid[slice];

    always_comb begin
      slice_entry[slice]  = '0;
      slice_decode[slice] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slice_gnt[slice][port]) begin
          slice_entry[slice]  = slice_entry[slice] | port_head[port];
          slice_decode[slice] = slice_decode[slice] | port_head_decode[port];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_lock_q[slice] <= 1'b0;
      end else if (slice_take[slice]) begin
        slice_lock_q[slice] <= !slice_entry[slice].final_beat;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_lock_port_q[slice] <= '0;
      end else if (slice_take[slice]) begin
        slice_lock_port_q[slice] <= slice_gnt_port[slice];
      end
    end

    // SLICE OUTPUT REGISTER
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_out_valid_q[slice] <= 1'b0;
      end else if (slice_load[slice]) begin
        slice_out_valid_q[slice] <= slice_gnt_valid[slice];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_out_q[slice] <= '0;
      end else if (slice_take[slice]) begin
        slice_out_q[slice].port   <= slice_gnt_port[slice];
        slice_out_q[slice].decode <= slice_decode[slice];
        slice_out_q[slice].req    <= slice_entry[slice].req;
      end
    end

    assign dist_slice_req_valid_o[slice] = slice_out_valid_q[slice];
    assign dist_slice_req_o[slice] = slice_out_q[slice];
  end

  // RESPONSE RETURN
  lgn_dist_rsp u_rsp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slice_dist_rsp_valid_i(slice_dist_rsp_valid_i),
      .slice_dist_rsp_i      (slice_dist_rsp_i),
      .dist_slice_rsp_pop_o  (dist_slice_rsp_pop_o),
      .slice_dist_rej_valid_i(slice_dist_rej_valid_i),
      .slice_dist_rej_i      (slice_dist_rej_i),
      .dist_slice_rej_pop_o  (dist_slice_rej_pop_o),
      .dist_port_rsp_valid_o (dist_port_rsp_valid_o),
      .port_dist_rsp_ready_i (port_dist_rsp_ready_i),
      .dist_port_rsp_o       (dist_port_rsp_o)
  );

  // CLAIMS
  // A credited header claims its reservation at its handshake, and the slice takes the
  // claim in the next cycle, ahead of the request itself.
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_next;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_q;

  always_comb begin
    claim_next = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_push[port] && port_push_entry[port].first && port_dist_req_i[port].credited) begin
        claim_next[port_push_entry[port].slice][port][
            class_of_opcode(port_dist_req_i[port].opcode)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_slice_claim_q <= '0;
    end else begin
      dist_slice_claim_q <= claim_next;
    end
  end

  assign dist_slice_claim_o = dist_slice_claim_q;

  // GRANTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_port_grant_o <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            dist_port_grant_o[port][slice*NUM_CLASSES+cls] <= slice_dist_grant_i[slice][port][cls];
          end
        end
      end
    end
  end

endmodule
