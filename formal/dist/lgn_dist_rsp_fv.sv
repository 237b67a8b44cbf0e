// Response return of one requester port, fed by free slice queue heads and a free port.
module lgn_dist_rsp_fv
  import lgn_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk_i,

    // SLICE QUEUE HEADS
    input logic [NUM_SLICES-1:0]      rsp_valid_i,
    input logic [NUM_SLICES-1:0]      rsp_last_i,
    input logic [NUM_SLICES-1:0][1:0] rsp_type_i,
    input logic [NUM_SLICES-1:0]      rej_valid_i,
    input logic [NUM_SLICES-1:0]      rej_error_i,

    // PORT
    input logic port_ready_i
);

  // Two bits of beat count tell apart every beat of a slice that can be on its way, because
  // the output buffer holds two.
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned REJ_RUN = 4;
  // Most cycles with room that a head waits. The cover task reaches both.
  localparam int unsigned REJ_WAIT_MAX = 13;
  localparam int unsigned DATA_WAIT_MAX = 53;
  // Largest cost of a data turn: first beat, one cycle without the second beat, second beat
  localparam int unsigned TURN_COST = 3;
  localparam int unsigned REJ_WAIT_W = $clog2(REJ_WAIT_MAX + 2);
  localparam int unsigned DATA_WAIT_W = $clog2(DATA_WAIT_MAX + 2);

  typedef struct packed {
    logic                   last;   // copy of the beat's own last
    logic                   data;   // set in every data beat, clear in a refusal
    logic [SLICE_W-1:0]     slice;
    logic [COUNT_W-1:0]     count;
  } tag_t;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [COUNT_W-1:0] count;
  } rej_tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);
  localparam int unsigned REJ_TAG_W = $bits(rej_tag_t);

  // RESET
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // QUEUE COUNTS
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rsp_sent_q;  // beats popped
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rsp_seen_q;  // beats out at the port
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rej_sent_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rej_seen_q;

  // UNIT
  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_valid;
  lgn_rsp_t [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp;
  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_pop;
  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rej_valid;
  lgn_rej_t [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rej;
  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rej_pop;
  logic     [ NUM_PORTS-1:0]                port_rsp_valid;
  logic     [ NUM_PORTS-1:0]                port_ready;
  lgn_rsp_t [ NUM_PORTS-1:0]                port_rsp;

  // Only the watched port is fed. Every port has its own arbiters, lock and buffer built
  // from the same generate body, so what holds for one port holds for each.
  always_comb begin
    slice_rsp_valid = '0;
    slice_rsp = '0;
    slice_rej_valid = '0;
    slice_rej = '0;
    port_ready = '0;
    port_ready[PORT] = port_ready_i;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_rsp_valid[slice][PORT] = rsp_valid_i[slice];
      slice_rsp[slice][PORT].rtype = lgn_rsp_type_e'(rsp_type_i[slice]);
      slice_rsp[slice][PORT].last = rsp_last_i[slice];
      slice_rsp[slice][PORT].data[TAG_W-1:0] = tag_t'{
          last: rsp_last_i[slice],
          data: 1'b1,
          slice: SLICE_W'(slice),
          count: rsp_sent_q[slice]
      };
      slice_rej_valid[slice][PORT] = rej_valid_i[slice];
      slice_rej[slice][PORT].rtype = rej_error_i[slice] ? RSP_ERROR : RSP_RETRY;
      slice_rej[slice][PORT].rid[REJ_TAG_W-1:0] = rej_tag_t'{
          slice: SLICE_W'(slice), count: rej_sent_q[slice]
      };
    end
  end

  lgn_dist_rsp u_rsp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slice_dist_rsp_valid_i(slice_rsp_valid),
      .slice_dist_rsp_i      (slice_rsp),
      .dist_slice_rsp_pop_o  (slice_rsp_pop),
      .slice_dist_rej_valid_i(slice_rej_valid),
      .slice_dist_rej_i      (slice_rej),
      .dist_slice_rej_pop_o  (slice_rej_pop),
      .dist_port_rsp_valid_o (port_rsp_valid),
      .port_dist_rsp_ready_i (port_ready),
      .dist_port_rsp_o       (port_rsp)
  );

  // WATCHED PORT
  logic     [NUM_SLICES-1:0] rsp_pop;
  logic     [NUM_SLICES-1:0] rej_pop;
  logic                      room;
  logic                      fire;
  lgn_rsp_t                  out_beat;
  tag_t                      out_tag;
  rej_tag_t                  out_rej_tag;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      rsp_pop[slice] = slice_rsp_pop[slice][PORT];
      rej_pop[slice] = slice_rej_pop[slice][PORT];
    end
  end

  assign room = u_rsp.port_fifo_ready[PORT];
  assign fire = port_rsp_valid[PORT] && port_ready_i;
  assign out_beat = port_rsp[PORT];
  assign out_tag = tag_t'(out_beat.data[TAG_W-1:0]);
  assign out_rej_tag = rej_tag_t'(out_beat.rid[REJ_TAG_W-1:0]);

  // SLICE QUEUES
  // A head stays until it is popped. A data response has one or two beats, and the second
  // beat reaches the head at the latest one cycle after the first beat has left.
  logic [NUM_SLICES-1:0]      mid_q;    // first of two beats popped
  logic [NUM_SLICES-1:0]      fresh_q;  // and popped in the last cycle
  logic [NUM_SLICES-1:0]      rsp_held_q;
  logic [NUM_SLICES-1:0]      rsp_last_q;
  logic [NUM_SLICES-1:0][1:0] rsp_type_q;
  logic [NUM_SLICES-1:0]      rej_held_q;
  logic [NUM_SLICES-1:0]      rej_error_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (mid_q[slice] && !fresh_q[slice]) begin
        assume (rsp_valid_i[slice]);
      end
      if (mid_q[slice]) begin
        assume (rsp_last_i[slice]);
      end
      if (mid_q[slice] || !rsp_last_i[slice]) begin
        assume (rsp_type_i[slice] == RSP_DATA);
      end
      if (rsp_held_q[slice]) begin
        assume (rsp_valid_i[slice] && rsp_last_i[slice] == rsp_last_q[slice] &&
                rsp_type_i[slice] == rsp_type_q[slice]);
      end
      if (rej_held_q[slice]) begin
        assume (rej_valid_i[slice] && rej_error_i[slice] == rej_error_q[slice]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_sent_q <= '0;
      rej_sent_q <= '0;
      mid_q <= '0;
      fresh_q <= '0;
      rsp_held_q <= '0;
      rej_held_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (rsp_pop[slice]) begin
          rsp_sent_q[slice] <= rsp_sent_q[slice] + 1'b1;
          mid_q[slice] <= !rsp_last_i[slice];
        end
        if (rej_pop[slice]) begin
          rej_sent_q[slice] <= rej_sent_q[slice] + 1'b1;
        end
        fresh_q[slice] <= rsp_pop[slice] && !rsp_last_i[slice];
        rsp_held_q[slice] <= rsp_valid_i[slice] && !rsp_pop[slice];
        rej_held_q[slice] <= rej_valid_i[slice] && !rej_pop[slice];
      end
    end
    rsp_last_q <= rsp_last_i;
    rsp_type_q <= rsp_type_i;
    rej_error_q <= rej_error_i;
  end

  // PORT SIDE
  logic               out_open_q;
  logic [SLICE_W-1:0] out_slice_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_seen_q <= '0;
      rej_seen_q <= '0;
      out_open_q <= 1'b0;
      out_slice_q <= '0;
    end else if (fire) begin
      if (out_tag.data) begin
        rsp_seen_q[out_tag.slice] <= rsp_seen_q[out_tag.slice] + 1'b1;
        out_open_q <= !out_beat.last;
        out_slice_q <= out_tag.slice;
      end else begin
        rej_seen_q[out_beat.slice] <= rej_seen_q[out_beat.slice] + 1'b1;
        out_open_q <= 1'b0;
      end
    end
  end

  // WAIT COUNTS
  // Cycles with room in the output buffer in which a head waits, as the bound checker counts
  logic [NUM_SLICES-1:0][ REJ_WAIT_W-1:0] rej_wait_q;
  logic [NUM_SLICES-1:0][DATA_WAIT_W-1:0] data_wait_q;
  logic [NUM_SLICES-1:0]                  data_head;

  assign data_head = rsp_valid_i & ~mid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rej_wait_q  <= '0;
      data_wait_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (!rej_valid_i[slice] || rej_pop[slice]) begin
          rej_wait_q[slice] <= '0;
        end else if (room && rej_wait_q[slice] != '1) begin
          rej_wait_q[slice] <= rej_wait_q[slice] + 1'b1;
        end
        if (!data_head[slice] || rsp_pop[slice]) begin
          data_wait_q[slice] <= '0;
        end else if (room && data_wait_q[slice] != '1) begin
          data_wait_q[slice] <= data_wait_q[slice] + 1'b1;
        end
      end
    end
  end

  // OUTPUT BUFFER CONTENTS
  logic               [OUT_DEPTH-1:0] entry_valid;
  lgn_rsp_t           [OUT_DEPTH-1:0] entry;
  tag_t               [OUT_DEPTH-1:0] entry_tag;
  rej_tag_t           [OUT_DEPTH-1:0] entry_rej_tag;
  logic               [OUT_DEPTH-1:0] entry_data;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rsp_queued;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rej_queued;
  logic                               entries_ok;
  logic                               newest_open;  // newest entry is a first of two beats
  logic [SLICE_W-1:0]                 newest_slice;

  always_comb begin
    rsp_queued = '0;
    rej_queued = '0;
    entries_ok = 1'b1;
    for (int index = 0; index < OUT_DEPTH; index++) begin
      entry_valid[index] = index < int'(u_rsp.g_port[PORT].u_out_fifo.count_q);
      entry[index] = lgn_rsp_t'(u_rsp.g_port[PORT].u_out_fifo.storage_q[
          u_rsp.g_port[PORT].u_out_fifo.rd_ptr_q + 1'(index)]);
      entry_tag[index] = tag_t'(entry[index].data[TAG_W-1:0]);
      entry_rej_tag[index] = rej_tag_t'(entry[index].rid[REJ_TAG_W-1:0]);
      entry_data[index] = entry_tag[index].data;
      if (entry_valid[index]) begin
        if (entry_data[index]) begin
          entries_ok = entries_ok && entry_tag[index].last == entry[index].last &&
              entry_tag[index].count == rsp_seen_q[entry_tag[index].slice] +
              rsp_queued[entry_tag[index].slice];
          rsp_queued[entry_tag[index].slice] += 1'b1;
        end else begin
          entries_ok = entries_ok && entry[index].last &&
              (entry[index].rtype == RSP_RETRY || entry[index].rtype == RSP_ERROR) &&
              entry_rej_tag[index].slice == entry[index].slice &&
              entry_rej_tag[index].count == rej_seen_q[entry[index].slice] +
              rej_queued[entry[index].slice];
          rej_queued[entry[index].slice] += 1'b1;
        end
      end
    end
    newest_open = 1'b0;
    newest_slice = '0;
    for (int index = 0; index < OUT_DEPTH; index++) begin
      if (entry_valid[index]) begin
        newest_open = entry_data[index] && !entry[index].last;
        newest_slice = entry_tag[index].slice;
      end
    end
  end

  // REMAINING WAIT
  // An upper bound on the cycles with room that a waiting head still needs. The rest of an
  // open response costs at most two cycles. A refusal then waits for the slices ahead of it
  // in the refusal arbiter, and for a data turn after every REJ_RUN refusals in a row. A
  // data response waits for up to REJ_RUN refusals before each turn and for the turns of
  // the slices ahead of it in the data arbiter.
  function automatic int unsigned lowest(logic [NUM_SLICES-1:0] mask);
    lowest = 0;
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      if (mask[slice]) begin
        lowest = slice;
      end
    end
  endfunction

  function automatic logic suffix(logic [NUM_SLICES-1:0] mask);
    suffix = mask != '0 && ((~mask) & ((~mask) + 1'b1)) == '0;
  endfunction

  logic                             locked;
  logic [SLICE_W-1:0]               lock_slice;
  int unsigned                      run;
  int unsigned                      lock_cost;
  int unsigned                      rej_lowest;
  int unsigned                      data_lowest;
  int unsigned                      rej_left [NUM_SLICES];
  int unsigned                      data_left[NUM_SLICES];

  assign locked = u_rsp.port_lock_q[PORT];
  assign lock_slice = u_rsp.port_lock_slice_q[PORT];
  assign run = int'(u_rsp.port_rej_run_q[PORT]);
  assign lock_cost = !locked ? 0 : fresh_q[lock_slice] ? 2 : 1;
  assign rej_lowest = lowest(u_rsp.g_port[PORT].u_rej_arb.mask_q);
  assign data_lowest = lowest(u_rsp.g_port[PORT].u_data_arb.mask_q);

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      automatic int unsigned rej_ahead = (slice + NUM_SLICES - rej_lowest) % NUM_SLICES;
      automatic int unsigned data_ahead = (slice + NUM_SLICES - data_lowest) % NUM_SLICES;
      automatic int unsigned after_lock = (slice + 2 * NUM_SLICES - lock_slice - 1) % NUM_SLICES;
      rej_left[slice] = lock_cost + rej_ahead +
          TURN_COST * (((locked ? 0 : run) + rej_ahead) / REJ_RUN);
      data_left[slice] = locked ? lock_cost + REJ_RUN + (TURN_COST + REJ_RUN) * after_lock :
          (REJ_RUN - run) + (TURN_COST + REJ_RUN) * data_ahead;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Pops only of heads, one a port and cycle, and none beside an open response
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (!rsp_pop[slice] || rsp_valid_i[slice]);
        assert (!rej_pop[slice] || rej_valid_i[slice]);
      end
      assert (({rsp_pop, rej_pop} & ({rsp_pop, rej_pop} - 1'b1)) == '0);
      if (mid_q != '0) begin
        assert (rej_pop == '0);
        assert ((rsp_pop & ~mid_q) == '0);
      end

      // Beats at the port in order, whole, and a response's beats back to back
      if (fire) begin
        if (out_tag.data) begin
          assert (out_tag.last == out_beat.last);
          assert (out_tag.count == rsp_seen_q[out_tag.slice]);
          if (out_open_q) begin
            assert (out_tag.slice == out_slice_q);
          end
        end else begin
          assert (!out_open_q);
          assert (out_beat.last);
          assert (out_beat.rtype == RSP_RETRY || out_beat.rtype == RSP_ERROR);
          assert (out_rej_tag.slice == out_beat.slice);
          assert (out_rej_tag.count == rej_seen_q[out_beat.slice]);
        end
      end

      // Head waits
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (int'(rej_wait_q[slice]) <= REJ_WAIT_MAX);
        assert (int'(data_wait_q[slice]) <= DATA_WAIT_MAX);
      end

`ifndef LGN_FV_COVER
      // INVARIANTS
      // The induction needs these, and the cover task leaves them out to save time.
      // Buffer and arbiter state
      assert (int'(u_rsp.g_port[PORT].u_out_fifo.count_q) <= OUT_DEPTH);
      assert (u_rsp.g_port[PORT].u_out_fifo.wr_ptr_q == u_rsp.g_port[PORT].u_out_fifo.rd_ptr_q +
          u_rsp.g_port[PORT].u_out_fifo.count_q[0]);
      assert (run <= REJ_RUN);
      assert (suffix(u_rsp.g_port[PORT].u_rej_arb.mask_q));
      assert (suffix(u_rsp.g_port[PORT].u_data_arb.mask_q));

      // Lock and open responses
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (mid_q[slice] == (locked && lock_slice == SLICE_W'(slice)));
        assert (!fresh_q[slice] || mid_q[slice]);
      end
      if (out_open_q) begin
        if (entry_valid[0]) begin
          assert (entry_data[0] && entry[0].last && entry_tag[0].slice == out_slice_q);
        end else begin
          assert (mid_q[out_slice_q]);
        end
      end
      if (entry_valid[0] && entry_data[0] && !entry[0].last && entry_valid[1]) begin
        assert (entry_data[1] && entry[1].last && entry_tag[1].slice == entry_tag[0].slice);
      end
      if (locked) begin
        assert (newest_open ? newest_slice == lock_slice :
                !entry_valid[0] && out_open_q && out_slice_q == lock_slice);
      end else begin
        assert (!newest_open);
      end

      // Every popped beat is in the buffer or out at the port
      assert (entries_ok);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        assert (rsp_sent_q[slice] == rsp_seen_q[slice] + rsp_queued[slice]);
        assert (rej_sent_q[slice] == rej_seen_q[slice] + rej_queued[slice]);
      end

      // Waits against the remaining bound
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (!rej_held_q[slice]) begin
          assert (rej_wait_q[slice] == '0);
        end
        if (rej_valid_i[slice]) begin
          assert (int'(rej_wait_q[slice]) + rej_left[slice] <= REJ_WAIT_MAX);
        end
        if (!(rsp_held_q[slice] && !mid_q[slice])) begin
          assert (data_wait_q[slice] == '0);
        end
        if (data_head[slice]) begin
          assert (int'(data_wait_q[slice]) + data_left[slice] <= DATA_WAIT_MAX);
        end
      end
`endif
    end
  end

`ifdef LGN_FV_COVER
  // Both bounds are reached
  logic [NUM_SLICES-1:0] rej_at_max;
  logic [NUM_SLICES-1:0] data_at_max;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      rej_at_max[slice] = rej_pop[slice] && int'(rej_wait_q[slice]) == REJ_WAIT_MAX;
      data_at_max[slice] = rsp_pop[slice] && !mid_q[slice] &&
          int'(data_wait_q[slice]) == DATA_WAIT_MAX;
    end
    if (rst_ni) begin
      cover (rej_at_max != '0);
      cover (data_at_max != '0);
    end
  end
`endif

endmodule
