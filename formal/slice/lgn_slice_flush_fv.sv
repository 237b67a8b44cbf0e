// One small slice in the middle of a clean of every line, following one dirty byte to memory.
module lgn_slice_flush_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS     = 4,
    parameter int unsigned WAYS     = 2,
    parameter int unsigned TRACKERS = 9,
    parameter int unsigned ID_BITS  = 4,  // free low bits of B IDs
    parameter int unsigned TAG_BITS = 2,  // free low bits of stored tags
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic clk_i,

    // AXI4 MEMORY
    input logic       mem_slice_aw_ready_i,
    input logic       mem_slice_w_ready_i,
    input logic       mem_slice_b_valid_i,
    input lgn_axi_b_t mem_slice_b_i,

    // FOLLOWED BYTE
    input logic [SET_BITS-1:0] sym_set_i,
    input logic [WAY_BITS-1:0] sym_way_i,
    input logic [OFFSET_W-1:0] sym_offset_i,
    input logic [         7:0] sym_byte_i,
    input logic [         7:0] mem_init_i
);

  localparam int unsigned WARM_CYCLES = 12;
  localparam int unsigned LANE_W = $clog2(STRB_W);
  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - SET_BITS;
  localparam int unsigned TAG_DATA_W = STORED_TAG_W + 2 + PART_W;
  localparam int unsigned TAG_CODE_W = TAG_DATA_W + 7;
  localparam int unsigned RECENCY_W = NUM_PARTS * PART_W;
  localparam int unsigned RECENCY_BASE = WAYS * (2 + PART_W + HG_W);
  localparam int unsigned REPL_ROW_W = RECENCY_BASE + RECENCY_W + RECENCY_W / 16;
  localparam int unsigned ROW_W = SET_BITS - 1 + WAY_BITS;
  localparam int unsigned NUM_IDS = 1 << ID_BITS;
  localparam logic [2:0] PHASE_WALK = 3'd3;
  localparam logic [OFFSET_W-1:0] COVER_OFFSET = 6'd42;  // beat 1, word 1, byte 2

  // RESET
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // WARM START
  // The neighbours stay idle for the reset sweep and its settling. The script simulates
  // these cycles and then frees the arrays and the walk state, so the bound counts cycles
  // of the walk only.
  logic [3:0] warm_q = '0;
  logic       open;
  logic       opened_q = 1'b0;
  logic       first;  // first cycle of the walk

  always_ff @(posedge clk_i) begin
    if (warm_q != 4'(WARM_CYCLES)) begin
      warm_q <= warm_q + 4'd1;
    end
    opened_q <= open;
  end

  assign open  = warm_q == 4'(WARM_CYCLES);
  assign first = open && !opened_q;

  // FOLLOWED BYTE
  // Drawn in the reset cycle and held. The anyconst attribute does not pass through
  // read_slang, so the hold is explicit.
  logic [SET_BITS-1:0] sym_set;
  logic [WAY_BITS-1:0] sym_way;
  logic [OFFSET_W-1:0] sym_offset;
  logic [         7:0] sym_byte;
  logic [         7:0] mem_init;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sym_set    <= sym_set_i;
      sym_way    <= sym_way_i;
      sym_offset <= sym_offset_i;
      sym_byte   <= sym_byte_i;
      mem_init   <= mem_init_i;
    end
  end

  logic                  sym_beat;
  logic [    LANE_W-1:0] sym_lane;
  logic [     ROW_W-1:0] sym_row;  // data array row of the line

  assign sym_beat       = sym_offset[OFFSET_W-1];
  assign sym_lane       = sym_offset[LANE_W-1:0];
  assign sym_row        = {sym_set[SET_BITS-1:1], sym_way};

  // SELECTS
  // Variable part selects are written as loops over constant offsets, because Yosys fills
  // a select past the end with x, which the AIGER model refuses.
  function automatic logic [7:0] lane_of(input logic [DATA_W-1:0] data,
                                         input logic [LANE_W-1:0] lane);
    logic [7:0] value;
    value = '0;
    for (int index = 0; index < STRB_W; index++) begin
      if (32'(lane) == index) value = data[index*8+:8];
    end
    return value;
  endfunction

  function automatic logic [TAG_CODE_W-1:0] entry_of(input logic [WAYS*TAG_CODE_W-1:0] row,
                                                     input logic [WAY_BITS-1:0] way);
    logic [TAG_CODE_W-1:0] entry;
    entry = '0;
    for (int index = 0; index < WAYS; index++) begin
      if (32'(way) == index) entry = row[index*TAG_CODE_W+:TAG_CODE_W];
    end
    return entry;
  endfunction

  // IDLE NEIGHBOURS
  // No request, no register write and no scrub. The clean of every line was accepted
  // before the first cycle, so the command input stays low.
  lgn_slice_req_t dist_req;
  lgn_mt_cmd_t    mt_cmd;
  lgn_part_cfg_t  cfg;
  lgn_cnt_req_t   cnt_req;
  lgn_axi_r_t     mem_r;
  lgn_axi_b_t     mem_b;
  logic           env_aw_ready;
  logic           env_w_ready;

  always_comb begin
    dist_req = '0;
    mt_cmd = '0;
    cfg = '0;
    cfg.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
    cfg.way_mask = '1;
    cfg.quota = '1;
    cnt_req = '0;
    mem_r = '0;
    mem_b = mem_slice_b_i;
    mem_b.id[AXI_ID_W-1:ID_BITS] = '0;
    mem_b.resp = AXI_RESP_OKAY;
  end

  // SLICE
  logic                                            slice_dist_req_ready;
  logic         [  NUM_PORTS-1:0]                  slice_dist_rsp_valid;
  lgn_rsp_t     [  NUM_PORTS-1:0]                  slice_dist_rsp;
  logic         [  NUM_PORTS-1:0]                  slice_dist_rej_valid;
  lgn_rej_t     [  NUM_PORTS-1:0]                  slice_dist_rej;
  logic         [  NUM_PORTS-1:0]                  slice_dist_rej_room;
  logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant;
  logic                                            slice_mem_ar_valid;
  lgn_axi_ax_t                                     slice_mem_ar;
  logic                                            slice_mem_aw_valid;
  lgn_axi_ax_t                                     slice_mem_aw;
  logic                                            slice_mem_w_valid;
  lgn_axi_w_t                                      slice_mem_w;
  logic                                            slice_mem_r_ready;
  logic                                            slice_mem_b_ready;
  logic                                            slice_regs_mt_done;
  logic                                            slice_regs_sweep_done;
  logic                                            slice_regs_cnt_valid;
  logic         [      CNT_W-1:0]                  slice_regs_cnt_value;
  lgn_err_evt_t [NUM_ERR_SRC-1:0]                  slice_regs_err;
  logic                                            mem_b_valid;

  assign mem_b_valid = mem_slice_b_valid_i && open;

  lgn_slice #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_slice (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .dist_slice_req_valid_i   (1'b0),
      .slice_dist_req_ready_o   (slice_dist_req_ready),
      .dist_slice_req_i         (dist_req),
      .slice_dist_rsp_valid_o   (slice_dist_rsp_valid),
      .slice_dist_rsp_o         (slice_dist_rsp),
      .dist_slice_rsp_pop_i     ('0),
      .slice_dist_rej_valid_o   (slice_dist_rej_valid),
      .slice_dist_rej_o         (slice_dist_rej),
      .dist_slice_rej_pop_i     ('0),
      .slice_dist_rej_room_o    (slice_dist_rej_room),
      .dist_slice_claim_i       ('0),
      .slice_dist_grant_o       (slice_dist_grant),
      .slice_mem_ar_valid_o     (slice_mem_ar_valid),
      .mem_slice_ar_ready_i     (1'b1),
      .slice_mem_ar_o           (slice_mem_ar),
      .slice_mem_aw_valid_o     (slice_mem_aw_valid),
      .mem_slice_aw_ready_i     (env_aw_ready),
      .slice_mem_aw_o           (slice_mem_aw),
      .slice_mem_w_valid_o      (slice_mem_w_valid),
      .mem_slice_w_ready_i      (env_w_ready),
      .slice_mem_w_o            (slice_mem_w),
      .mem_slice_r_valid_i      (1'b0),
      .slice_mem_r_ready_o      (slice_mem_r_ready),
      .mem_slice_r_i            (mem_r),
      .mem_slice_b_valid_i      (mem_b_valid),
      .slice_mem_b_ready_o      (slice_mem_b_ready),
      .mem_slice_b_i            (mem_b),
      .regs_slice_cfg_i         (cfg),
      .regs_slice_end_interval_i(1'b0),
      .regs_slice_scrub_period_i(16'd0),
      .regs_slice_mt_valid_i    (1'b0),
      .regs_slice_mt_cmd_i      (mt_cmd),
      .slice_regs_mt_done_o     (slice_regs_mt_done),
      .slice_regs_sweep_done_o  (slice_regs_sweep_done),
      .regs_slice_cnt_valid_i   (1'b0),
      .regs_slice_cnt_req_i     (cnt_req),
      .slice_regs_cnt_valid_o   (slice_regs_cnt_valid),
      .slice_regs_cnt_value_o   (slice_regs_cnt_value),
      .slice_regs_err_o         (slice_regs_err)
  );

  // SYMBOLIC START
  // flush_start.ys frees the tag and replacement RAMs, the occupancy counters and the
  // walk state of the maintenance engine after the warm cycles. In the first cycle the
  // arrays hold what an idle slice can hold, the followed way holds a valid dirty line,
  // and the engine is walking a clean of every line with no step in flight and its cursor
  // at or before the followed way. Every other flop keeps its value from the sweep, so the
  // trackers, queues and pipelines are empty.
  logic [WAYS*TAG_CODE_W-1:0] start_tag_rows [SETS];
  logic [    REPL_ROW_W-1:0]  start_repl_rows[SETS];
  logic [    TAG_CODE_W-1:0]  sym_entry;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      start_tag_rows[set]  = u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q[set];
      start_repl_rows[set] = u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q[set];
    end
    sym_entry = entry_of(start_tag_rows[sym_set], sym_way);
  end

  lgn_slice_start_chk #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .ASSUME(1'b1)
  ) u_start (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .idle     (first),
      .array_err(1'b0),
      .tag_rows (start_tag_rows),
      .repl_rows(start_repl_rows),
      .occ      (u_slice.u_tag_pipe.u_repl.u_part.occ_q)
  );

  // Line address of the followed line, and the dirty lines of every set, taken in the
  // first cycle
  logic [LINE_ADDR_W-1:0] sym_line_q;
  logic [LINE_ADDR_W-1:0] start_lines_q[SETS][WAYS];
  logic [SETS-1:0][WAYS-1:0] start_dirty_q;

  always_ff @(posedge clk_i) begin
    if (first) begin
      sym_line_q <= {sym_entry[STORED_TAG_W-1:0], sym_set};
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          start_lines_q[set][way] <= {start_tag_rows[set][way*TAG_CODE_W+:STORED_TAG_W],
                                      SET_BITS'(set)};
          start_dirty_q[set][way] <= start_tag_rows[set][way*TAG_CODE_W+TAG_DATA_W-1] &&
              start_tag_rows[set][way*TAG_CODE_W+TAG_DATA_W-2];
        end
      end
    end
  end

  // Whether a write burst is of a line that was dirty in the first cycle
  logic aw_of_dirty;

  always_comb begin
    aw_of_dirty = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (start_dirty_q[set][way] &&
            slice_mem_aw.addr[ADDR_W-1:OFFSET_W] == start_lines_q[set][way]) begin
          aw_of_dirty = 1'b1;
        end
      end
    end
  end

  // Stored tags use their low TAG_BITS bits and every owner is partition 0. Other lines
  // and partitions are cleaned alike, and the narrowing keeps the SECDED trees of the tag
  // lookups small. Every recency list holds the partitions in order, because a clean step
  // chooses no victim.
  always_comb begin
    if (first) begin
      for (int set = 0; set < SETS; set++) begin
        for (int slot = 0; slot < NUM_PARTS; slot++) begin
          assume (start_repl_rows[set][RECENCY_BASE+slot*PART_W+:PART_W] == PART_W'(slot));
        end
        for (int way = 0; way < WAYS; way++) begin
          assume (start_tag_rows[set][way*TAG_CODE_W+TAG_BITS+:STORED_TAG_W-TAG_BITS] == '0);
          assume (start_tag_rows[set][way*TAG_CODE_W+STORED_TAG_W+:PART_W] == '0);
        end
      end
    end
  end

  always_comb begin
    if (first) begin
      assume (sym_entry[TAG_DATA_W-1]);  // valid
      assume (sym_entry[TAG_DATA_W-2]);  // dirty
      assume (u_slice.u_maint.phase_q == PHASE_WALK);
      assume (u_slice.u_maint.job_q.op == MT_OP_CLEAN);
      assume (u_slice.u_maint.job_q.scope == MT_SCOPE_ALL);
      assume (u_slice.u_maint.job_q.part == '0);
      assume (u_slice.u_maint.job_q.line == '0);
      assume (!u_slice.u_maint.job_q.drain);
      assume (!u_slice.u_maint.cur_done_q);
      assume ({u_slice.u_maint.cur_set_q, u_slice.u_maint.cur_way_q} <= {sym_set, sym_way});
`ifdef LGN_FV_COVER
      // The covers follow the last way of the walk from its own step, so that the walk
      // ends within the bound. Every other way is invalid and the offset is fixed, which
      // leaves the solver little to search.
      assume (sym_set == SET_BITS'(SETS - 1) && sym_way == WAY_BITS'(WAYS - 1));
      assume ({u_slice.u_maint.cur_set_q, u_slice.u_maint.cur_way_q} == {sym_set, sym_way});
      assume (sym_offset == COVER_OFFSET);
      assume (sym_byte == 8'h5A && mem_init == 8'hA5);
      assume (sym_entry[STORED_TAG_W-1:0] == '0);
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (set != SETS - 1 || way != WAYS - 1) begin
            assume (!start_tag_rows[set][way*TAG_CODE_W+TAG_DATA_W-1]);
          end
        end
      end
`endif
    end
  end

  // DATA ARRAY READS
  // The data array RAMs and decoders are cut, so a read returns any word with any check
  // outcome. The followed line reads with the followed byte in its lane and no word
  // poisoned or uncorrectable, which is what the array holds because the walk writes no
  // data. Every read is zero outside the followed lane, which keeps the SECDED trees of
  // the line buffer small. A byte moved to another lane still shows, as a zero in the
  // followed lane.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read
    always_comb begin
      if (rst_ni && u_slice.u_data_array.g_bank[bank].u_bank.b_valid_q) begin
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (word * 8 + lane != 32'(sym_lane)) begin
              assume (u_slice.u_data_array.g_bank[bank].u_bank.b_data[word][lane*8+:8] == '0);
            end
          end
        end
`ifdef LGN_FV_COVER
        assume (u_slice.u_data_array.g_bank[bank].u_bank.b_ce == '0);
`endif
        if (bank % 2 == 32'(sym_set[0]) &&
            u_slice.u_data_array.g_bank[bank].u_bank.b_q.row == sym_row) begin
          assume (u_slice.u_data_array.g_bank[bank].u_bank.b_ue == '0);
          assume (u_slice.u_data_array.g_bank[bank].u_bank.b_poison == '0);
          if (bank / 2 == 32'(sym_beat)) begin
            assume (lane_of(u_slice.u_data_array.g_bank[bank].u_bank.b_data, sym_lane) ==
                    sym_byte);
          end
        end
      end
    end

    // The read assumption holds only while nothing writes data into the array
    always_comb begin
      if (rst_ni && u_slice.u_data_array.g_bank[bank].u_bank.issue) begin
        assert (u_slice.u_data_array.g_bank[bank].u_bank.head.op != DA_WR_FILL);
        assert (u_slice.u_data_array.g_bank[bank].u_bank.head.op != DA_WR_HIT);
      end
    end
  end

  // AXI4 MEMORY
  // The memory takes one AW at a time and its two W beats after it, which AXI4 allows and
  // which ties each W burst to its AW, then owes its B. B comes with any delay and is held
  // until taken. The memory byte is the value of the last W beat that wrote it.
  logic [NUM_IDS-1:0] b_owed_q;
  logic               w_open_q;
  logic [ID_BITS-1:0] w_id_q;
  logic               w_line_q;  // the open burst writes the followed line
  logic               w_beat_q;
  logic               b_held_q;
  lgn_axi_b_t         b_q;
  logic [ID_BITS-1:0] b_id;
  logic               w_fire;
  logic               aw_fire;
  logic               mem_written_q;
  logic [        7:0] mem_q;
  logic [        1:0] sym_writes_q;  // bursts to the followed line
  logic [        7:0] memory;

`ifdef LGN_FV_COVER
  // The covers take AW and W at once
  assign env_aw_ready = !w_open_q && open;
  assign env_w_ready = w_open_q;
`else
  assign env_aw_ready = mem_slice_aw_ready_i && !w_open_q && open;
  assign env_w_ready = mem_slice_w_ready_i && w_open_q;
`endif
  assign aw_fire = slice_mem_aw_valid && env_aw_ready;
  assign w_fire = slice_mem_w_valid && env_w_ready;
  assign b_id = mem_slice_b_i.id[ID_BITS-1:0];
  assign memory = mem_written_q ? mem_q : mem_init;

  logic sym_strobe;

  always_comb begin
    sym_strobe = 1'b0;
    for (int index = 0; index < STRB_W; index++) begin
      if (32'(sym_lane) == index) sym_strobe = slice_mem_w.strb[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q      <= '0;
      w_open_q      <= 1'b0;
      w_id_q        <= '0;
      w_line_q      <= 1'b0;
      w_beat_q      <= 1'b0;
      b_held_q      <= 1'b0;
      b_q           <= '0;
      mem_written_q <= 1'b0;
      mem_q         <= '0;
      sym_writes_q  <= '0;
    end else begin
      b_held_q <= mem_b_valid && !slice_mem_b_ready;
      b_q      <= mem_slice_b_i;
      if (aw_fire) begin
        w_open_q <= 1'b1;
        w_id_q   <= slice_mem_aw.id[ID_BITS-1:0];
        w_line_q <= slice_mem_aw.addr[ADDR_W-1:OFFSET_W] == sym_line_q;
        w_beat_q <= 1'b0;
        if (slice_mem_aw.addr[ADDR_W-1:OFFSET_W] == sym_line_q && sym_writes_q != '1) begin
          sym_writes_q <= sym_writes_q + 2'd1;
        end
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
        if (w_line_q && w_beat_q == sym_beat && sym_strobe) begin
          mem_written_q <= 1'b1;
          mem_q         <= lane_of(slice_mem_w.data, sym_lane);
        end
        if (slice_mem_w.last) begin
          w_open_q         <= 1'b0;
          b_owed_q[w_id_q] <= 1'b1;
        end
      end
      if (mem_b_valid && slice_mem_b_ready) begin
        b_owed_q[b_id] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (b_held_q) begin
        assume (mem_slice_b_valid_i);
        assume (mem_slice_b_i == b_q);
      end
      if (mem_b_valid) begin
        assume (b_owed_q[b_id]);
      end
`ifdef LGN_FV_COVER
      if (b_owed_q != '0) begin
        assume (mem_slice_b_valid_i);
      end
`endif
    end
  end

  // FOLLOWED STEP
  // The clean step of the followed way as the engine sees its answer, and the write-back
  // that it starts, open from the answer until its tracker reports no memory write
  logic        follow_out;
  lgn_tp_out_t engine_out;
  logic        answered_q;
  logic        wb_open_q;
  logic        wb_ended_q;
  logic [TRK_W-1:0] wb_trk_q;
  logic [2:0]  since_q;  // cycles since the answer, saturating
  logic        wb_pending;

  // Indexed by a loop, because an index past the trackers would read as x
  always_comb begin
    wb_pending = 1'b0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      if (32'(wb_trk_q) == trk) begin
        wb_pending = u_slice.trk_mt_wr_pending[trk];
      end
    end
  end

  assign engine_out = u_slice.trk_mt_out;
  assign follow_out = open && u_slice.trk_mt_out_valid &&
      engine_out.kind inside {TP_OUT_MT_DONE, TP_OUT_MT_WB, TP_OUT_MT_BUSY} &&
      engine_out.line[SET_BITS-1:0] == sym_set && engine_out.way[WAY_BITS-1:0] == sym_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= 1'b0;
      wb_open_q  <= 1'b0;
      wb_ended_q <= 1'b0;
      wb_trk_q   <= '0;
      since_q    <= '0;
    end else begin
      if (follow_out) begin
        answered_q <= 1'b1;
      end
      if (follow_out && engine_out.kind == TP_OUT_MT_WB) begin
        wb_open_q <= 1'b1;
        wb_trk_q  <= engine_out.trk;
      end else if (wb_open_q && !wb_pending) begin
        wb_open_q  <= 1'b0;
        wb_ended_q <= 1'b1;
      end
      if (answered_q && since_q != '1) begin
        since_q <= since_q + 3'd1;
      end
    end
  end

  logic [TAG_CODE_W-1:0] sym_entry_now;

  assign sym_entry_now = entry_of(u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q[sym_set], sym_way);

  // PROPERTIES
  // Only lines that were dirty in the first cycle are written. Every W beat of the
  // followed line carries the followed byte in its lane, without poison, and the line is
  // written once. The clean step of the followed way answers
  // MT_WB, the way is then clean and still holds the line, and when the tracker's memory
  // write ends, memory holds the byte. A clean of every line reports done only then.
  always_comb begin
    if (rst_ni && open) begin
      assert (!slice_mem_ar_valid);
      if (w_fire && w_line_q) begin
        assert (!slice_mem_w.user);
        if (w_beat_q == sym_beat) begin
          assert (sym_strobe);
          assert (lane_of(slice_mem_w.data, sym_lane) == sym_byte);
        end
      end
      if (aw_fire) begin
        assert (aw_of_dirty);
      end
      if (aw_fire && slice_mem_aw.addr[ADDR_W-1:OFFSET_W] == sym_line_q) begin
        assert (sym_writes_q == '0);
      end
      if (follow_out) begin
        assert (!answered_q);
        assert (engine_out.kind == TP_OUT_MT_WB);
      end
      if (answered_q && since_q >= 3'd2) begin
        assert (sym_entry_now[TAG_DATA_W-1]);
        assert (!sym_entry_now[TAG_DATA_W-2]);
        assert ({sym_entry_now[STORED_TAG_W-1:0], sym_set} == sym_line_q);
      end
      if (wb_open_q && !wb_pending) begin
        assert (mem_written_q);
        assert (memory == sym_byte);
      end
      if (slice_regs_mt_done) begin
        assert (wb_ended_q);
        assert (memory == sym_byte);
      end
    end
  end

  // COVERS
  // The answer of the followed step, a W beat of the byte, the end of its write with the
  // byte in memory, and the clean of every line done
  always_comb begin
    if (rst_ni && open) begin
      cover (follow_out && engine_out.kind == TP_OUT_MT_WB);
      cover (w_fire && w_line_q && w_beat_q == sym_beat);
      cover (wb_ended_q && memory == sym_byte && sym_byte != mem_init);
      cover (slice_regs_mt_done && wb_ended_q);
    end
  end

  // The sweep has ended when the walk starts
  always_ff @(posedge clk_i) begin
    if (open) begin
      assert (slice_regs_sweep_done);
    end
  end

endmodule
