// Request side of the distributor, fed by free requester ports and free slice ready and room.
module lgn_dist_req_fv
  import lgn_pkg::*;
(
    input logic clk_i,

    // REQUESTER PORTS
    input logic [NUM_PORTS-1:0]             req_valid_i,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] req_addr_i,
    input logic [NUM_PORTS-1:0]             req_last_i,

    // SLICES
    input logic [NUM_SLICES-1:0]                slice_ready_i,
    input logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_room_i,
    input logic [NUM_SLICES-1:0]                sweep_done_i
);

  // A waiting header sees each of the other seven ports win once, for two transfers.
  localparam int unsigned WAIT_MAX = 2 * (NUM_PORTS - 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);
  localparam int unsigned DEPTH = DIST_PORT_DEPTH;

  // Same layout as the distributor's port buffer entry
  typedef struct packed {
    lgn_req_t req;
    logic [SLICE_W-1:0] slice;
    logic first;
    logic final_beat;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // RESET
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // UNIT
  logic           [ NUM_PORTS-1:0] port_ready;
  lgn_req_t       [ NUM_PORTS-1:0] port_req;
  logic           [NUM_SLICES-1:0] slice_valid;
  lgn_slice_req_t [NUM_SLICES-1:0] slice_req;

  always_comb begin
    port_req = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_req[port].addr = req_addr_i[port];
      port_req[port].last = req_last_i[port];
    end
  end

  // The response side and the claims are left idle.
  lgn_dist u_dist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .port_dist_req_valid_i  (req_valid_i),
      .dist_port_req_ready_o  (port_ready),
      .port_dist_req_i        (port_req),
      .dist_port_rsp_valid_o  (),
      .port_dist_rsp_ready_i  ('0),
      .dist_port_rsp_o        (),
      .dist_port_grant_o      (),
      .dist_slice_req_valid_o (slice_valid),
      .slice_dist_req_ready_i (slice_ready_i),
      .dist_slice_req_o       (slice_req),
      .slice_dist_rsp_valid_i ('0),
      .slice_dist_rsp_i       ('0),
      .dist_slice_rsp_pop_o   (),
      .slice_dist_rej_valid_i ('0),
      .slice_dist_rej_i       ('0),
      .dist_slice_rej_pop_o   (),
      .slice_dist_rej_room_i  (slice_room_i),
      .slice_dist_grant_i     ('0),
      .dist_slice_claim_o     (),
      .slice_dist_sweep_done_i(sweep_done_i)
  );

  // INTERNAL VIEW
  logic   [ NUM_PORTS-1:0]                      head_valid;
  entry_t [ NUM_PORTS-1:0]                      head;
  logic   [ NUM_PORTS-1:0][                1:0] count;
  logic   [ NUM_PORTS-1:0][                1:0] rd_ptr;
  logic   [ NUM_PORTS-1:0][                1:0] wr_ptr;
  entry_t [ NUM_PORTS-1:0][          DEPTH-1:0] entry;  // oldest first
  logic   [ NUM_PORTS-1:0]                      pop;
  logic   [ NUM_PORTS-1:0][                1:0] frame;
  logic   [ NUM_PORTS-1:0][        SLICE_W-1:0] frame_slice;
  logic   [NUM_SLICES-1:0][      NUM_PORTS-1:0] mask;
  logic   [NUM_SLICES-1:0]                      lock;
  logic   [NUM_SLICES-1:0][         PORT_W-1:0] lock_port;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_view
    logic [ENTRY_W-1:0] storage[DEPTH];

    assign storage = u_dist.g_port[port].u_port_fifo.storage_q;
    assign count[port] = u_dist.g_port[port].u_port_fifo.count_q;
    assign rd_ptr[port] = u_dist.g_port[port].u_port_fifo.rd_ptr_q;
    assign wr_ptr[port] = u_dist.g_port[port].u_port_fifo.wr_ptr_q;
    assign head_valid[port] = count[port] != '0;
    assign head[port] = entry[port][0];

    always_comb begin
      for (int index = 0; index < DEPTH; index++) begin
        automatic int unsigned slot = (int'(rd_ptr[port]) + index) % DEPTH;
        entry[port][index] = entry_t'(storage[slot]);
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_view
    assign mask[slice] = u_dist.g_slice[slice].u_slice_arb.mask_q;
  end

  assign pop = u_dist.port_pop;
  assign frame = u_dist.port_frame_q;
  assign frame_slice = u_dist.port_slice_q;
  assign lock = u_dist.slice_lock_q;
  assign lock_port = u_dist.slice_lock_port_q;

  // SLICE SIDE
  // A slice's request is open between the fire of a header without last and the fire of
  // its second beat, as the bound checker tracks it.
  logic [NUM_SLICES-1:0]                slice_fire;
  logic [NUM_SLICES-1:0]                slice_open_q;
  logic [NUM_SLICES-1:0]                load_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] room_q;
  logic [NUM_SLICES-1:0]                second_due_q;  // a header without last left
  logic [NUM_SLICES-1:0][   PORT_W-1:0] fire_port_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] mask_q;

  assign slice_fire = slice_valid & slice_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slice_open_q <= '0;
      load_q <= '0;
      second_due_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_fire[slice]) begin
          slice_open_q[slice] <= !slice_open_q[slice] && !slice_req[slice].req.last;
        end
        load_q[slice] <= !slice_valid[slice] || slice_ready_i[slice];
        second_due_q[slice] <= slice_fire[slice] && !slice_open_q[slice] &&
            !slice_req[slice].req.last;
      end
    end
    room_q <= slice_room_i;
    mask_q <= mask;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      fire_port_q[slice] <= slice_req[slice].port;
    end
  end

  // HEADER WAITS
  // A header waits while it heads its port's buffer behind the rest of its request, and
  // its slice has ready and room for the port. A cycle without either ends the wait, so
  // the bound holds for every stretch in which the slice keeps both high.
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0]         waiting;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0]         buffered;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][WAIT_W-1:0] wait_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        buffered[slice][port] = head_valid[port] && head[port].first &&
            head[port].slice == SLICE_W'(slice) && (head[port].final_beat || count[port] >= 2);
        waiting[slice][port] = buffered[slice][port] && slice_room_i[slice][port] &&
            slice_ready_i[slice];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (!waiting[slice][port] || pop[port]) begin
            wait_q[slice][port] <= '0;
          end else if (wait_q[slice][port] != '1) begin
            wait_q[slice][port] <= wait_q[slice][port] + 1'b1;
          end
        end
      end
    end
  end

  // REMAINING WAIT
  // Two cycles for every port ahead of the header in the round robin, and one for a
  // second beat still to go.
  function automatic int unsigned lowest(logic [NUM_PORTS-1:0] bits);
    lowest = 0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (bits[port]) begin
        lowest = port;
      end
    end
  endfunction

  function automatic logic suffix(logic [NUM_PORTS-1:0] bits);
    suffix = bits != '0 && ((~bits) & ((~bits) + 1'b1)) == '0;
  endfunction

  int unsigned left[NUM_SLICES][NUM_PORTS];

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        left[slice][port] = 2 * ((port + NUM_PORTS - lowest(mask[slice])) % NUM_PORTS) +
            (lock[slice] ? 1 : 0);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        // A header newly in the register was granted with room for its port
        if (slice_valid[slice] && !slice_open_q[slice] && load_q[slice]) begin
          assert (room_q[slice][slice_req[slice].port]);
        end

        // The second beat follows at once, from the same port, and the round robin stays
        if (second_due_q[slice]) begin
          assert (slice_valid[slice]);
          assert (slice_req[slice].port == fire_port_q[slice]);
          assert (mask[slice] == mask_q[slice]);
        end

        for (int port = 0; port < NUM_PORTS; port++) begin
          assert (int'(wait_q[slice][port]) <= WAIT_MAX);
        end
      end

`ifndef LGN_FV_COVER
      // INVARIANTS
      // Port buffers hold whole requests in order, and the newest entry agrees with the
      // framing state.
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (count[port] <= 2'(DEPTH));
        assert (rd_ptr[port] < 2'(DEPTH));
        assert (int'(wr_ptr[port]) == (int'(rd_ptr[port]) + int'(count[port])) % DEPTH);
        assert (frame[port] != 2'd3);
        for (int index = 0; index < DEPTH; index++) begin
          if (index < int'(count[port])) begin
            if (entry[port][index].first) begin
              assert (entry[port][index].final_beat == entry[port][index].req.last);
            end else begin
              assert (entry[port][index].final_beat);
            end
            if (index + 1 < int'(count[port])) begin
              if (entry[port][index].first && !entry[port][index].final_beat) begin
                assert (!entry[port][index+1].first);
                assert (entry[port][index+1].slice == entry[port][index].slice);
              end else begin
                assert (entry[port][index+1].first);
              end
            end
            if (index + 1 == int'(count[port])) begin
              if (frame[port] == 2'd1) begin
                assert (entry[port][index].first && !entry[port][index].final_beat);
                assert (entry[port][index].slice == frame_slice[port]);
              end else begin
                assert (entry[port][index].final_beat);
              end
            end
          end
        end
        if (count[port] == '0) begin
          assert (frame[port] != 2'd1);
        end
      end

      // A locked slice holds the header, and the second beat heads its port's buffer.
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (suffix(mask[slice]));
        if (lock[slice]) begin
          assert (head_valid[lock_port[slice]]);
          assert (!head[lock_port[slice]].first);
          assert (head[lock_port[slice]].slice == SLICE_W'(slice));
          assert (slice_valid[slice] && !slice_open_q[slice]);
          assert (slice_req[slice].port == lock_port[slice]);
          assert (!slice_req[slice].req.last);
          assert (lowest(mask[slice]) == (int'(lock_port[slice]) + 1) % NUM_PORTS);
        end else if (slice_valid[slice] && !slice_open_q[slice]) begin
          assert (slice_req[slice].req.last);
        end
        if (slice_open_q[slice]) begin
          assert (slice_valid[slice]);
        end
      end

      // A second beat at a port's head has its slice locked on it
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (head_valid[port] && !head[port].first) begin
          assert (lock[head[port].slice] && lock_port[head[port].slice] == PORT_W'(port));
        end
      end

      // Waits against the remaining bound
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (wait_q[slice][port] != '0) begin
            assert (buffered[slice][port]);
            assert (int'(wait_q[slice][port]) + left[slice][port] <= WAIT_MAX);
          end
        end
      end
`endif
    end
  end

`ifdef LGN_FV_COVER
  // The bound is reached
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] at_max;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        at_max[slice][port] = waiting[slice][port] && pop[port] &&
            int'(wait_q[slice][port]) == WAIT_MAX;
      end
    end
    if (rst_ni) begin
      cover (at_max != '0);
    end
  end
`endif

endmodule
