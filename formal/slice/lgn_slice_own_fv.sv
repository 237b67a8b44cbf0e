// Line ownership, occupancy and quota of the slice in lgn_slice_fv.
module lgn_slice_own_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS     = 4,
    parameter int unsigned WAYS     = 4,
    parameter int unsigned TRACKERS = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i  // neighbours free
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned TAG_DATA_W = TAG_W + 2 + PART_W;
  localparam int unsigned TAG_CHECK_W = 7;
  localparam int unsigned TAG_CODE_W = TAG_DATA_W + TAG_CHECK_W;
  localparam int unsigned COUNT_W = $clog2(SETS * WAYS + 1);
  localparam logic [2:0] MAINT_WALK = 3'd3;  // phases of lgn_maint
  localparam logic [2:0] MAINT_WAIT_B = 3'd4;

  // TAG ARRAY
  // Every stored entry is decoded here from the RAM rows. An entry holds a line when its
  // valid bit is set and its check bits are those of its data. Nothing flips a bit in
  // formal and no tag read is uncorrectable, so no entry may hold the poison code either.
  logic [SETS-1:0][WAYS-1:0]                 entry_valid;
  logic [SETS-1:0][WAYS-1:0]                 entry_coded;
  logic [SETS-1:0][WAYS-1:0][PART_W-1:0]     entry_owner;
  logic [SETS-1:0][WAYS-1:0][TAG_W-1:0]      entry_tag;
  logic [SETS-1:0][WAYS-1:0][TAG_CODE_W-1:0] entry_code;

  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic [TAG_CODE_W-1:0] good_code;

      assign entry_code[set][way] =
          u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q[set][way*TAG_CODE_W+:TAG_CODE_W];

      lgn_secded_enc #(
          .DATA_W (TAG_DATA_W),
          .CHECK_W(TAG_CHECK_W)
      ) u_good (
          .data_i  (entry_code[set][way][TAG_DATA_W-1:0]),
          .poison_i(1'b0),
          .code_o  (good_code)
      );

      assign entry_coded[set][way] = entry_code[set][way] == good_code;
      assign entry_valid[set][way] = entry_coded[set][way] && entry_code[set][way][TAG_DATA_W-1];
      assign entry_owner[set][way] = entry_code[set][way][TAG_W+:PART_W];
      assign entry_tag[set][way] = entry_code[set][way][TAG_W-1:0];
    end
  end

  // ALLOCATIONS IN FLIGHT
  logic [TRACKERS-1:0]                  alloc_busy;
  logic [TRACKERS-1:0][LINE_ADDR_W-1:0] alloc_line;
  logic [TRACKERS-1:0][WAY_W-1:0]       alloc_way;

  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      alloc_busy[trk] = u_slice.u_tracker.way_busy[trk];
      alloc_line[trk] = u_slice.u_tracker.line[trk];
      alloc_way[trk]  = u_slice.u_tracker.way[trk];
    end
  end

  // OCCUPANCY AND QUOTA
  logic [NUM_PARTS-1:0][COUNT_W-1:0] lines_owned;
  logic [NUM_PARTS-1:0][OCC_W-1:0]   occ;
  logic [NUM_PARTS-1:0][QUOTA_W-1:0] quota;

  always_comb begin
    lines_owned = '0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      occ[part]   = u_slice.u_tag_pipe.u_repl.u_part.occ_q[part];
      quota[part] = u_slice.u_tag_pipe.u_repl.u_part.quota_q[part];
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (entry_valid[set][way] && entry_owner[set][way] == PART_W'(part)) begin
            lines_owned[part] = lines_owned[part] + COUNT_W'(1);
          end
        end
      end
    end
  end

  // PAST VALUES
  // The occupancy change of a row decided at T4 is applied at T5, in the cycle in which the
  // row is written into the tag RAM, so each counter equals the array's count one cycle
  // later. A drain step is seen in the counter two cycles after T4.
  logic                              swept_q;
  logic                              checked_q;
  logic [NUM_PARTS-1:0][OCC_W-1:0]   occ_q;
  logic [NUM_PARTS-1:0][QUOTA_W-1:0] quota_q;
  logic                              drain_step_q;
  logic                              drain_step_q2;
  logic [NUM_PARTS-1:0][QUOTA_W-1:0] quota_q2;
  logic [NUM_PARTS-1:0][1:0]         since_change_q;
  logic [NUM_PARTS-1:0]              drain_failed_q;
  logic [NUM_PARTS-1:0]              drain_over;
  logic [NUM_PARTS-1:0]              settled;

  // A partition is settled when no drain of it is due or running, none has ended over the
  // quota since the quota last changed, and the flags of a new quota have had three cycles
  // to reach the maintenance engine.
  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      drain_over[part] = u_slice.slice_regs_err_o[ERR_SRC_MT].valid &&
          u_slice.slice_regs_err_o[ERR_SRC_MT].code == ERR_DRAIN_OVER_QUOTA &&
          u_slice.slice_regs_err_o[ERR_SRC_MT].info[PART_W-1:0] == PART_W'(part);
      settled[part] = !u_slice.u_maint.drain_pending_q[part] &&
          !(u_slice.u_maint.job_q.drain && u_slice.u_maint.job_q.part == PART_W'(part) &&
            u_slice.u_maint.phase_q inside {MAINT_WALK, MAINT_WAIT_B}) &&
          since_change_q[part] == 2'd3 && quota[part] == quota_q[part] && !drain_failed_q[part];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q        <= 1'b0;
      checked_q      <= 1'b0;
      occ_q          <= '0;
      quota_q        <= '0;
      drain_step_q   <= 1'b0;
      drain_step_q2  <= 1'b0;
      quota_q2       <= '0;
      since_change_q <= '0;
      drain_failed_q <= '0;
    end else begin
      swept_q      <= u_slice.slice_regs_sweep_done_o;
      checked_q    <= swept_q;
      occ_q        <= occ;
      quota_q      <= quota;
      drain_step_q <= u_slice.u_tag_pipe.s4_q.valid && u_slice.u_tag_pipe.s4_q.mt_drain;
      drain_step_q2 <= drain_step_q;
      quota_q2     <= quota_q;
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (quota[part] != quota_q[part]) begin
          since_change_q[part] <= '0;
          drain_failed_q[part] <= 1'b0;
        end else begin
          if (since_change_q[part] != 2'd3) begin
            since_change_q[part] <= since_change_q[part] + 2'd1;
          end
          if (drain_over[part]) begin
            drain_failed_q[part] <= 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // Each property is one conjunction over its sets, ways, trackers or partitions, so the
  // engine checks one output per property and cycle.
  logic                 entries_coded;
  logic                 rows_unique;
  logic                 allocs_unique;
  logic                 allocs_only_own_way;
  logic [NUM_PARTS-1:0] owned_match;
  logic [NUM_PARTS-1:0] alloc_within_quota;
  logic [NUM_PARTS-1:0] drain_above_quota;
  logic [NUM_PARTS-1:0] settled_within_quota;

  always_comb begin
    entries_coded       = 1'b1;
    rows_unique         = 1'b1;
    allocs_unique       = 1'b1;
    allocs_only_own_way = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        // Every stored tag entry is a good code word
        entries_coded &= entry_coded[set][way];
        // The valid entries of a set hold different lines
        for (int other = way + 1; other < WAYS; other++) begin
          rows_unique &= !(entry_valid[set][way] && entry_valid[set][other] &&
                           entry_tag[set][way] == entry_tag[set][other]);
        end
      end
    end
    for (int trk = 0; trk < TRACKERS; trk++) begin
      // Two allocations in flight never hold one line or one way
      for (int other = trk + 1; other < TRACKERS; other++) begin
        allocs_unique &= !(alloc_busy[trk] && alloc_busy[other] &&
                           alloc_line[trk] == alloc_line[other]);
        allocs_unique &= !(alloc_busy[trk] && alloc_busy[other] &&
                           alloc_line[trk][SET_W-1:0] == alloc_line[other][SET_W-1:0] &&
                           alloc_way[trk] == alloc_way[other]);
      end
      // A line being installed is valid in no other way of its set
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          allocs_only_own_way &= !(alloc_busy[trk] &&
              alloc_line[trk][SET_W-1:0] == SET_W'(set) && alloc_way[trk] != WAY_W'(way) &&
              entry_valid[set][way] &&
              entry_tag[set][way] == alloc_line[trk][LINE_ADDR_W-1:SET_W]);
        end
      end
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      // Each occupancy counter equals the valid lines that its partition owns
      owned_match[part] = OCC_W'(lines_owned[part]) == occ[part];
      // An allocation never takes the occupancy above the quota. An allocation decided
      // next to a boundary may use the quota on either side of it.
      alloc_within_quota[part] = !(occ[part] > occ_q[part] && occ[part] > OCC_W'(quota[part]) &&
                                   occ[part] > OCC_W'(quota_q[part]) &&
                                   occ[part] > OCC_W'(quota_q2[part]));
      // A drain step never takes the occupancy below the quota. A step that lands next to a
      // boundary may use the quota on either side of it.
      drain_above_quota[part] = !(drain_step_q2 && occ[part] < occ_q[part] &&
                                  occ[part] < OCC_W'(quota[part]) &&
                                  occ[part] < OCC_W'(quota_q[part]) &&
                                  occ[part] < OCC_W'(quota_q2[part]));
      // A settled partition is within its quota
      settled_within_quota[part] = !settled[part] || occ[part] <= OCC_W'(quota[part]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && swept_q) begin
`ifdef LGN_FV_OWN
      assert (entries_coded);
      assert (rows_unique);
      assert (allocs_unique);
      assert (allocs_only_own_way);
`endif
`ifdef LGN_FV_OCC
      if (checked_q) begin
        assert (&owned_match);
      end
`endif
`ifdef LGN_FV_QUOTA
      if (checked_q) begin
        assert (&alloc_within_quota);
        assert (&drain_above_quota);
      end
      assert (&settled_within_quota);
`endif
    end
  end

  // COVERS
  logic                 alloc_written;
  logic [NUM_PARTS-1:0] alloc_to_quota;
  logic [NUM_PARTS-1:0] occ_rose_matched;
  logic [NUM_PARTS-1:0] occ_fell_matched;
  logic [NUM_PARTS-1:0] drain_fell;
  logic                 opened_q;

  // The symbolic start frees the occupancy but not occ_q here, so a change is counted
  // only from the second cycle of traffic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= 1'b0;
    end else begin
      opened_q <= open_i;
    end
  end

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      alloc_to_quota[part] = occ[part] > occ_q[part] && occ[part] == OCC_W'(quota[part]) &&
          quota[part] != '0;
      occ_rose_matched[part] = occ[part] > occ_q[part] && owned_match[part];
      occ_fell_matched[part] = occ[part] < occ_q[part] && owned_match[part];
      drain_fell[part] = drain_step_q2 && occ[part] < occ_q[part];
    end
  end

  always_comb begin
    alloc_written = 1'b0;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (alloc_busy[trk] && alloc_line[trk][SET_W-1:0] == SET_W'(set) &&
              alloc_way[trk] == WAY_W'(way) && entry_valid[set][way] &&
              entry_tag[set][way] == alloc_line[trk][LINE_ADDR_W-1:SET_W]) begin
            alloc_written = 1'b1;
          end
        end
      end
    end
  end

  // EVENTS
  // Outcomes at T4, where the tag RAM still holds the row that the lookup read. From the
  // symbolic start the bound reaches hits, evictions, drain steps and, with the scrubber
  // free, scrub steps. From the busy start it also reaches installs and failed fills, and
  // a hit shows free requests reaching the lines that the fixed traffic left.
  logic        outcome_valid;
  lgn_tp_out_t outcome;
  logic        outcome_set_full;

  assign outcome_valid = u_slice.tp_out_valid;
  assign outcome = u_slice.tp_out;
  assign outcome_set_full = &entry_valid[outcome.line[SET_W-1:0]];

`ifdef LGN_FV_OWN
  always_ff @(posedge clk_i) begin
    if (rst_ni && swept_q) begin
      cover (outcome_valid && outcome.kind inside {TP_OUT_READ_HIT, TP_OUT_WRITE_HIT});
`ifdef LGN_FV_START
      cover (outcome_valid && outcome.kind == TP_OUT_MISS && outcome_set_full &&
             !outcome.victim_wb);
`endif
      cover (outcome_valid && outcome.kind == TP_OUT_MISS && outcome.victim_wb);
      cover (u_slice.u_tag_pipe.s4_q.valid && u_slice.u_tag_pipe.s4_q.mt_drain);
`ifdef LGN_FV_SCRUB
      cover (u_slice.u_tag_pipe.s4_q.valid && u_slice.u_tag_pipe.s4_q.op == TP_OP_MT_SCRUB);
`endif
`ifdef LGN_FV_BUSY
      cover (outcome_valid && outcome.kind == TP_OUT_INSTALL);
      cover (outcome_valid && outcome.kind == TP_OUT_FILL_FAIL);
`endif
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni && checked_q) begin
`ifdef LGN_FV_OWN
      cover (alloc_written);
`endif
`ifdef LGN_FV_OCC
      cover (opened_q && |occ_rose_matched);
      cover (opened_q && |occ_fell_matched);
`endif
`ifdef LGN_FV_QUOTA
      cover (|alloc_to_quota);
`ifdef LGN_FV_BUSY
      cover (opened_q && |drain_fell);
`endif
`endif
    end
  end

endmodule

bind lgn_slice_fv lgn_slice_own_fv #(
    .SETS    (SETS),
    .WAYS    (WAYS),
    .TRACKERS(TRACKERS)
) u_own_fv (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .open_i(open)
);
