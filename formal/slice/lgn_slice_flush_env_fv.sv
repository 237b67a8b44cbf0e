// Requester, memory and registers of lgn_slice_flush_fv, with the byte that they follow.
module lgn_slice_flush_env_fv
  import lgn_pkg::*;
#(
    parameter int unsigned LINE_BITS = 3,  // free low line address bits of requests
    parameter int unsigned ID_BITS   = 4   // free low bits of R and B IDs
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUESTER
    input  logic                          dist_slice_req_valid_i,
    input  logic                          slice_dist_req_ready_i,
    input  lgn_slice_req_t                dist_slice_req_i,
    output logic                          env_second_o,
    output logic           [OFFSET_W-1:0] env_offset_o,
    input  logic                          slice_dist_rsp_valid_i,
    input  lgn_rsp_t                      slice_dist_rsp_i,

    // AXI4 MEMORY
    input  logic        slice_mem_ar_valid_i,
    input  lgn_axi_ax_t slice_mem_ar_i,
    input  logic        slice_mem_aw_valid_i,
    input  lgn_axi_ax_t slice_mem_aw_i,
    output logic        mem_slice_aw_ready_o,
    input  logic        slice_mem_w_valid_i,
    input  lgn_axi_w_t  slice_mem_w_i,
    output logic        mem_slice_w_ready_o,
    input  logic        mem_slice_r_valid_i,
    input  logic        slice_mem_r_ready_i,
    input  lgn_axi_r_t  mem_slice_r_i,
    input  logic        mem_slice_b_valid_i,
    input  logic        slice_mem_b_ready_i,
    input  lgn_axi_b_t  mem_slice_b_i,

    // REGISTERS
    input logic regs_slice_mt_valid_i,
    input logic slice_regs_mt_done_i,
    input logic slice_regs_sweep_done_i
);

  localparam int unsigned NUM_IDS = 1 << ID_BITS;
  localparam int unsigned LANE_W = $clog2(STRB_W);

  // SYMBOLIC BYTE
  // The line, the byte and the byte's first memory value are drawn from free values in
  // the reset cycle and held. The anyconst attribute does not pass through read_slang, so
  // the hold is explicit.
  logic [LINE_BITS-1:0] sym_line_free;  // left undriven, so free in every cycle
  logic [ OFFSET_W-1:0] sym_offset_free;
  logic [          7:0] mem_init_free;
  logic [LINE_BITS-1:0] sym_line;
  logic [ OFFSET_W-1:0] sym_offset;
  logic [          7:0] mem_init;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sym_line   <= sym_line_free;
      sym_offset <= sym_offset_free;
      mem_init   <= mem_init_free;
    end
  end

  logic              sym_beat;
  logic [LANE_W-1:0] sym_lane;

  assign env_offset_o = sym_offset;
  assign sym_beat = sym_offset[OFFSET_W-1];
  assign sym_lane = sym_offset[LANE_W-1:0];

  function automatic logic on_line(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:OFFSET_W] == LINE_ADDR_W'(sym_line);
  endfunction

  // REQUEST FRAMING
  // One request is outstanding at a time. It is complete with its last transfer and ends
  // with its last response beat.
  logic                          req_fire;
  logic                          second_q;
  logic                          busy_q;
  logic           [OFFSET_W-1:0] first_q;  // offset and length of the header
  logic           [OFFSET_W-1:0] end_q;
  logic                          req_held_q;
  lgn_slice_req_t                req_q;

  assign req_fire = dist_slice_req_valid_i && slice_dist_req_ready_i;
  assign env_second_o = second_q;

  // WRITTEN BYTE
  // A transfer writes the byte when it carries the byte's line beat, the byte is in the
  // range of the request and its strobe is set.
  logic [OFFSET_W-1:0] xfer_first;
  logic [OFFSET_W-1:0] xfer_end;
  logic                xfer_beat;
  logic                xfer_writes;
  logic                out_write_q;  // the outstanding request is a write
  logic                out_line_q;  // it is on the symbolic line
  logic                out_writes_q;  // it writes the symbolic byte
  logic [         7:0] out_value_q;
  logic                rsp_beat_q;  // line beat of the next DATA beat

  always_comb begin
    xfer_first = second_q ? first_q : dist_slice_req_i.req.addr[OFFSET_W-1:0];
    xfer_end = second_q ? end_q : dist_slice_req_i.decode.end_byte[OFFSET_W-1:0];
    xfer_beat = second_q ? 1'b1 : dist_slice_req_i.req.addr[OFFSET_W-1];
    xfer_writes = (second_q ? out_write_q : dist_slice_req_i.req.opcode == OPC_WRITE) &&
        (second_q ? out_line_q : on_line(dist_slice_req_i.req.addr)) && xfer_beat == sym_beat &&
        sym_offset >= xfer_first && sym_offset <= xfer_end && dist_slice_req_i.req.strb[sym_lane];
  end

  // SHADOW AND MEMORY BYTE
  // The shadow holds the value of the last write to the byte that was acknowledged, and
  // the memory byte the value of the last W beat that wrote it. Both start from the
  // byte's first memory value.
  logic       shadow_written_q;
  logic [7:0] shadow_q;
  logic       mem_written_q;
  logic [7:0] mem_q;
  logic [7:0] latest;
  logic [7:0] memory;
  logic       rsp_last;

  assign latest   = shadow_written_q ? shadow_q : mem_init;
  assign memory   = mem_written_q ? mem_q : mem_init;
  assign rsp_last = slice_dist_rsp_valid_i && slice_dist_rsp_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q         <= 1'b0;
      busy_q           <= 1'b0;
      first_q          <= '0;
      end_q            <= '0;
      req_held_q       <= 1'b0;
      req_q            <= '0;
      out_write_q      <= 1'b0;
      out_line_q       <= 1'b0;
      out_writes_q     <= 1'b0;
      out_value_q      <= '0;
      rsp_beat_q       <= 1'b0;
      shadow_written_q <= 1'b0;
      shadow_q         <= '0;
    end else begin
      req_held_q <= dist_slice_req_valid_i && !slice_dist_req_ready_i;
      req_q      <= dist_slice_req_i;
      if (req_fire) begin
        second_q <= !second_q && !dist_slice_req_i.req.last;
        if (!second_q) begin
          first_q      <= dist_slice_req_i.req.addr[OFFSET_W-1:0];
          end_q        <= dist_slice_req_i.decode.end_byte[OFFSET_W-1:0];
          out_write_q  <= dist_slice_req_i.req.opcode == OPC_WRITE;
          out_line_q   <= on_line(dist_slice_req_i.req.addr);
          out_writes_q <= xfer_writes;
          rsp_beat_q   <= dist_slice_req_i.req.addr[OFFSET_W-1];
        end else if (xfer_writes) begin
          out_writes_q <= 1'b1;
        end
        if (xfer_writes) begin
          out_value_q <= dist_slice_req_i.req.data[sym_lane*8+:8];
        end
        if (dist_slice_req_i.req.last) begin
          busy_q <= 1'b1;
        end
      end
      if (slice_dist_rsp_valid_i && slice_dist_rsp_i.rtype == RSP_DATA) begin
        rsp_beat_q <= 1'b1;
      end
      if (rsp_last) begin
        busy_q <= 1'b0;
        if (slice_dist_rsp_i.rtype == RSP_ACK && out_writes_q) begin
          shadow_written_q <= 1'b1;
          shadow_q         <= out_value_q;
        end
      end
    end
  end

  // AXI4 MEMORY
  // Reads: an R beat answers a read in flight with its ID, beat 0 first. Writes: the
  // memory takes one AW at a time and its two W beats after it, then owes its B.
  logic       [NUM_IDS-1:0] ar_open_q;
  logic       [NUM_IDS-1:0] ar_line_q;
  logic       [NUM_IDS-1:0] r_beat_q;
  logic       [NUM_IDS-1:0] b_owed_q;
  logic                     w_open_q;  // an AW waits for its W beats
  logic       [ID_BITS-1:0] w_id_q;
  logic                     w_line_q;
  logic                     w_beat_q;
  logic                     r_held_q;
  lgn_axi_r_t               r_q;
  logic                     b_held_q;
  lgn_axi_b_t               b_q;
  logic       [ID_BITS-1:0] r_id;
  logic       [ID_BITS-1:0] b_id;
  logic                     r_fire;
  logic                     w_fire;

  assign mem_slice_aw_ready_o = !w_open_q;
  assign mem_slice_w_ready_o = w_open_q;
  assign r_id = mem_slice_r_i.id[ID_BITS-1:0];
  assign b_id = mem_slice_b_i.id[ID_BITS-1:0];
  assign r_fire = mem_slice_r_valid_i && slice_mem_r_ready_i;
  assign w_fire = slice_mem_w_valid_i && w_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q     <= '0;
      ar_line_q     <= '0;
      r_beat_q      <= '0;
      b_owed_q      <= '0;
      w_open_q      <= 1'b0;
      w_id_q        <= '0;
      w_line_q      <= 1'b0;
      w_beat_q      <= 1'b0;
      r_held_q      <= 1'b0;
      r_q           <= '0;
      b_held_q      <= 1'b0;
      b_q           <= '0;
      mem_written_q <= 1'b0;
      mem_q         <= '0;
    end else begin
      r_held_q <= mem_slice_r_valid_i && !slice_mem_r_ready_i;
      r_q      <= mem_slice_r_i;
      b_held_q <= mem_slice_b_valid_i && !slice_mem_b_ready_i;
      b_q      <= mem_slice_b_i;
      if (r_fire) begin
        r_beat_q[r_id] <= !r_beat_q[r_id];
        if (r_beat_q[r_id]) begin
          ar_open_q[r_id] <= 1'b0;
        end
      end
      if (slice_mem_ar_valid_i) begin
        ar_open_q[slice_mem_ar_i.id[ID_BITS-1:0]] <= 1'b1;
        ar_line_q[slice_mem_ar_i.id[ID_BITS-1:0]] <= on_line(slice_mem_ar_i.addr);
        r_beat_q[slice_mem_ar_i.id[ID_BITS-1:0]]  <= 1'b0;
      end
      if (slice_mem_aw_valid_i && !w_open_q) begin
        w_open_q <= 1'b1;
        w_id_q   <= slice_mem_aw_i.id[ID_BITS-1:0];
        w_line_q <= on_line(slice_mem_aw_i.addr);
        w_beat_q <= 1'b0;
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
        if (w_line_q && w_beat_q == sym_beat && slice_mem_w_i.strb[sym_lane]) begin
          mem_written_q <= 1'b1;
          mem_q         <= slice_mem_w_i.data[sym_lane*8+:8];
        end
        if (slice_mem_w_i.last) begin
          w_open_q         <= 1'b0;
          b_owed_q[w_id_q] <= 1'b1;
        end
      end
      if (mem_slice_b_valid_i && slice_mem_b_ready_i) begin
        b_owed_q[b_id] <= 1'b0;
      end
    end
  end

  // REGISTERS
  // One clean of every line at a time, busy from its command to its done
  logic mt_busy_q;
  logic mt_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mt_busy_q <= 1'b0;
      mt_done_q <= 1'b0;
    end else begin
      mt_done_q <= slice_regs_mt_done_i;
      if (regs_slice_mt_valid_i) begin
        mt_busy_q <= 1'b1;
      end else if (slice_regs_mt_done_i && !mt_done_q) begin
        mt_busy_q <= 1'b0;
      end
    end
  end

  logic clean_done;

  assign clean_done = mt_busy_q && slice_regs_mt_done_i && !mt_done_q;

  // ASSUMPTIONS
  always_comb begin
    if (rst_ni) begin
      // REQUESTER
      // A transfer is held until taken. Requests are legal and framed, one at a time,
      // and none is in flight while a clean runs.
      if (req_held_q) begin
        assume (dist_slice_req_valid_i);
        assume (dist_slice_req_i == req_q);
      end
      if (dist_slice_req_valid_i && !second_q) begin
        assume (!busy_q);
        assume (!mt_busy_q);
        assume (!dist_slice_req_i.decode.crosses);
      end

      // AXI4 MEMORY
      // An R beat or B answers a transaction in flight, so no beat is stray, and R and B
      // are held until taken. A beat of the symbolic line carries the memory byte.
      if (r_held_q) begin
        assume (mem_slice_r_valid_i);
        assume (mem_slice_r_i == r_q);
      end
      if (b_held_q) begin
        assume (mem_slice_b_valid_i);
        assume (mem_slice_b_i == b_q);
      end
      if (mem_slice_r_valid_i) begin
        assume (ar_open_q[r_id]);
        if (ar_line_q[r_id] && r_beat_q[r_id] == sym_beat) begin
          assume (mem_slice_r_i.data[sym_lane*8+:8] == memory);
        end
      end
      if (mem_slice_b_valid_i) begin
        assume (b_owed_q[b_id]);
      end

      // REGISTERS
      // A clean starts with no request in flight and none offered
      if (regs_slice_mt_valid_i) begin
        assume (!mt_busy_q);
        assume (!busy_q);
        assume (!second_q);
        assume (!dist_slice_req_valid_i);
      end
    end
  end

  // PROPERTIES
  // A DATA beat of the symbolic byte's line beat returns the latest value, and when a
  // clean of every line is done, memory holds it.
  logic data_on_byte;

  assign data_on_byte = slice_dist_rsp_valid_i && slice_dist_rsp_i.rtype == RSP_DATA &&
      busy_q && !out_write_q && out_line_q && rsp_beat_q == sym_beat;

  always_comb begin
    if (rst_ni) begin
      if (data_on_byte) begin
        assert (!slice_dist_rsp_i.poison);
        assert (slice_dist_rsp_i.data[sym_lane*8+:8] == latest);
      end
      if (clean_done) begin
        assert (memory == latest);
      end
      if (w_fire && w_line_q) begin
        assert (!slice_mem_w_i.user);
      end
    end
  end

  // COVERS
  // Any read of the byte, any clean, a write of a new value, a read of it, and a clean
  // after it
  always_comb begin
    if (rst_ni) begin
      cover (data_on_byte);
      cover (clean_done);
      cover (shadow_written_q && shadow_q != mem_init);
      cover (data_on_byte && shadow_written_q);
      cover (clean_done && shadow_written_q && shadow_q != mem_init);
    end
  end

endmodule
