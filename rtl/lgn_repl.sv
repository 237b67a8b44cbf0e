// Replacement and partitioning state of one slice with its replacement RAM.
module lgn_repl
  import lgn_pkg::*;
#(
    parameter  int unsigned WAYS     = NUM_WAYS,
    parameter  int unsigned SETS     = DEFAULT_SETS,
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned SET_W    = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // OPERATION AT T0
    input logic                    tp_repl_valid_i,
    input logic       [ SET_W-1:0] tp_repl_set_i,
    input logic       [ SET_W-1:0] tp_repl_match_set_i,  // copy of the set for the bypass
    input lgn_tp_op_e              tp_repl_op_i,
    input logic                    tp_repl_drain_i,
    input logic       [PART_W-1:0] tp_repl_part_i,
    input lgn_kind_e               tp_repl_kind_i,

    // TAG FACTS AT T3
    input logic                            tp_repl_hit_t3_i,
    input logic [WAY_BITS-1:0]             tp_repl_way_t3_i,
    input logic [    WAYS-1:0]             tp_repl_tag_valid_t3_i,
    input logic [    WAYS-1:0][PART_W-1:0] tp_repl_tag_owner_t3_i,
    input logic [    WAYS-1:0]             tp_repl_tag_ue_t3_i,

    // BUSY WAYS AT T3 AND RESOLUTION AT T4
    input  logic         [     WAYS-1:0] tp_repl_busy_t3_i,
    input  logic         [     WAYS-1:0] tp_repl_busy_t4_i,
    input  logic         [     WAYS-1:0] tp_repl_ue_t4_i,
    input  logic                         tp_repl_cancel_t4_i,
    output logic                         repl_tp_res_valid_t4_o,
    output lgn_tp_out_e                  repl_tp_res_t4_o,
    output logic         [    WAY_W-1:0] repl_tp_way_t4_o,
    output lgn_err_evt_t                 repl_tp_err_t4_o,
    output logic         [NUM_PARTS-1:0] repl_tp_over_quota_o,
    output logic                         repl_tp_drain_evict_t4_o,
    output logic                         repl_tp_drain_retry_t4_o,

    // CONFIGURATION AND COUNTERS
    input  lgn_part_cfg_t             regs_repl_cfg_i,
    input  logic                      regs_repl_end_interval_i,
    input  logic                      regs_repl_cnt_valid_i,
    input  lgn_cnt_req_t              regs_repl_cnt_req_i,
    output logic                      repl_regs_cnt_valid_o,
    output logic          [CNT_W-1:0] repl_regs_cnt_value_o
);

  // SIZE LIMITS
  if (size_problem(SETS, WAYS, NUM_TRK) != "") begin : g_size_check
    $error("%s", size_problem(SETS, WAYS, NUM_TRK));
  end

  // ROW LAYOUT
  localparam int unsigned ENTRY_W = 1 + PART_W + HG_W + 1;
  localparam int unsigned RECENCY_W = NUM_PARTS * PART_W;
  localparam int unsigned RECENCY_BASE = WAYS * ENTRY_W;
  localparam int unsigned RECENCY_CHUNK_W = 16;
  localparam int unsigned RECENCY_PAR_W = RECENCY_W / RECENCY_CHUNK_W;
  localparam int unsigned RECENCY_PAR_BASE = RECENCY_BASE + RECENCY_W;
  localparam int unsigned ROW_W = RECENCY_PAR_BASE + RECENCY_PAR_W;
  localparam int unsigned RAM_ID = 16;  // fault-injection numbering

  typedef struct packed {
    logic [NUM_PARTS-1:0][PART_W-1:0] recency;  // position 0 is the most recent
    logic [WAYS-1:0][PART_W-1:0]      part;
    logic [WAYS-1:0][HG_W-1:0]        hg;
    logic [WAYS-1:0]                  valid;
  } row_t;

  typedef struct packed {
    logic              valid;
    logic [SET_W-1:0]  set;
    lgn_tp_op_e        op;
    logic              drain;
    logic [PART_W-1:0] part;
    lgn_kind_e         kind;
  } stage_t;

  // Rows as they left the previous two T4 stages, for the bypass
  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    row_t             row;
  } write_t;

  function automatic row_t sweep_row();
    row_t row;
    row = '0;
    for (int unsigned slot = 0; slot < NUM_PARTS; slot++) begin
      row.recency[slot] = PART_W'(slot);
    end
    return row;
  endfunction

  function automatic logic [ROW_W-1:0] encode_row(input row_t row);
    logic [ROW_W-1:0] bits;
    for (int unsigned way = 0; way < WAYS; way++) begin
      bits[way*ENTRY_W+:ENTRY_W] = {
        ^{row.part[way], row.hg[way], row.valid[way]}, row.part[way], row.hg[way], row.valid[way]
      };
    end
    bits[RECENCY_BASE+:RECENCY_W] = row.recency;
    for (int unsigned chunk = 0; chunk < RECENCY_PAR_W; chunk++) begin
      bits[RECENCY_PAR_BASE+chunk] = ^row.recency[chunk*(RECENCY_CHUNK_W/PART_W)+:
          RECENCY_CHUNK_W/PART_W];
    end
    return bits;
  endfunction

  // PIPELINE REGISTERS
  stage_t                            s1_q;
  stage_t                            s2_q;
  stage_t                            s3_q;
  stage_t                            s4_q;

  row_t                              s2_row_q;
  logic   [    WAYS-1:0]             s2_way_ok_q;
  logic                              s2_recency_ok_q;
  row_t                              s3_row_q;
  logic   [    WAYS-1:0]             s3_way_ok_q;
  logic                              s3_recency_ok_q;
  row_t                              s4_row_q;  // rebuilt from the tag entries after a parity error
  logic   [    WAYS-1:0]             s4_way_ok_q;
  logic                              s4_parity_err_q;
  logic   [    WAYS-1:0]             s4_raw_valid_q;
  logic   [    WAYS-1:0][PART_W-1:0] s4_raw_part_q;
  logic                              s4_hit_q;
  logic   [WAY_BITS-1:0]             s4_way_q;

  write_t                            write1_q;
  logic   [   SET_W-1:0]             ram_waddr_q;  // copy of write1_q.set for the macro pins
  row_t                              write2_row_q;
  row_t                              update_row_q;  // copy of write1_q.row for T4 alone

  // Bypass selects, decided one cycle ahead: stage N meets the row written this cycle
  logic                              s1_write1_q;
  logic                              s1_write2_q;
  logic                              s2_write1_q;
  logic                              s3_write1_q;
  logic                              s4_write1_q;
  logic                              s4_update_q;  // copy of s4_write1_q for the row merge

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s1_q.valid <= tp_repl_valid_i;
      s2_q.valid <= s1_q.valid;
      s3_q.valid <= s2_q.valid;
      s4_q.valid <= s3_q.valid;
      if (tp_repl_valid_i) begin
        s1_q.set   <= tp_repl_match_set_i;
        s1_q.op    <= tp_repl_op_i;
        s1_q.drain <= tp_repl_drain_i;
        s1_q.part  <= tp_repl_part_i;
        s1_q.kind  <= tp_repl_kind_i;
      end
      if (s1_q.valid) begin
        s2_q <= s1_q;
      end
      if (s2_q.valid) begin
        s3_q <= s2_q;
      end
      if (s3_q.valid) begin
        s4_q <= s3_q;
      end
    end
  end

  // REPLACEMENT RAM
  logic [ROW_W-1:0] ram_rdata;
  logic [ROW_W-1:0] ram_wdata;

  assign ram_wdata = encode_row(write1_q.row);

  lgn_ram_1r1w #(
      .DEPTH     (SETS),
      .WIDTH     (ROW_W),
      .RAM_ID    (RAM_ID),
      .HOLD_RDATA(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (tp_repl_valid_i),
      .raddr_i(tp_repl_set_i),
      .rdata_o(ram_rdata),
      .we_i   (write1_q.valid),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata)
  );

  // T1 DECODE AND BYPASS
  // The read in the T0 cycle misses the row written in that same cycle, so both earlier
  // T4 results are merged here.
  row_t            ram_row;
  logic [WAYS-1:0] ram_way_ok;
  logic            ram_recency_ok;
  row_t            t1_row;
  logic [WAYS-1:0] t1_way_ok;
  logic            t1_recency_ok;
  logic            t1_hit_write1;
  logic            t1_hit_write2;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = ram_rdata[way*ENTRY_W+:ENTRY_W];
      ram_row.valid[way] = entry[0];
      ram_row.hg[way] = entry[HG_W:1];
      ram_row.part[way] = entry[HG_W+PART_W:HG_W+1];
      ram_way_ok[way] = !(^entry);
    end
    ram_row.recency = ram_rdata[RECENCY_BASE+:RECENCY_W];
    ram_recency_ok  = 1'b1;
    for (int unsigned chunk = 0; chunk < RECENCY_PAR_W; chunk++) begin
      if (^{ram_rdata[RECENCY_BASE+chunk*RECENCY_CHUNK_W+:RECENCY_CHUNK_W],
            ram_rdata[RECENCY_PAR_BASE+chunk]}) begin
        ram_recency_ok = 1'b0;
      end
    end
  end

  assign t1_hit_write1 = s1_write1_q;
  assign t1_hit_write2 = s1_write2_q;

  always_comb begin
    t1_row        = ram_row;
    t1_way_ok     = ram_way_ok;
    t1_recency_ok = ram_recency_ok;
    if (t1_hit_write1) begin
      t1_row        = write1_q.row;
      t1_way_ok     = '1;
      t1_recency_ok = 1'b1;
    end else if (t1_hit_write2) begin
      t1_row        = write2_row_q;
      t1_way_ok     = '1;
      t1_recency_ok = 1'b1;
    end
  end

  // T2 BYPASS
  row_t            t2_row;
  logic [WAYS-1:0] t2_way_ok;
  logic            t2_recency_ok;
  logic            t2_hit_write1;

  assign t2_hit_write1 = s2_write1_q;
  assign t2_row        = t2_hit_write1 ? write1_q.row : s2_row_q;
  assign t2_way_ok     = t2_hit_write1 ? '1 : s2_way_ok_q;
  assign t2_recency_ok = t2_hit_write1 || s2_recency_ok_q;

  // T3 BYPASS AND REBUILD
  row_t            t3_row;
  logic [WAYS-1:0] t3_way_ok;
  logic            t3_parity_err;
  logic            t3_hit_write1;
  row_t            t3_rebuilt;
  row_t            t3_key_row;

  assign t3_hit_write1 = s3_write1_q;
  assign t3_row = t3_hit_write1 ? write1_q.row : s3_row_q;
  assign t3_way_ok = t3_hit_write1 ? '1 : s3_way_ok_q;
  assign t3_parity_err = !t3_hit_write1 && (!(&s3_way_ok_q) || !s3_recency_ok_q)
                       && s3_q.op != TP_OP_SWEEP;

  always_comb begin
    t3_rebuilt       = sweep_row();
    t3_rebuilt.valid = tp_repl_tag_valid_t3_i;
    t3_rebuilt.part  = tp_repl_tag_owner_t3_i;
    t3_key_row       = t3_parity_err ? t3_rebuilt : t3_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_row_q        <= '0;
      s2_way_ok_q     <= '0;
      s2_recency_ok_q <= 1'b0;
      s3_row_q        <= '0;
      s3_way_ok_q     <= '0;
      s3_recency_ok_q <= 1'b0;
      s4_row_q        <= '0;
      s4_way_ok_q     <= '0;
      s4_parity_err_q <= 1'b0;
      s4_raw_valid_q  <= '0;
      s4_raw_part_q   <= '0;
      s4_hit_q        <= 1'b0;
      s4_way_q        <= '0;
    end else begin
      if (s1_q.valid) begin
        s2_row_q        <= t1_row;
        s2_way_ok_q     <= t1_way_ok;
        s2_recency_ok_q <= t1_recency_ok;
      end
      if (s2_q.valid) begin
        s3_row_q        <= t2_row;
        s3_way_ok_q     <= t2_way_ok;
        s3_recency_ok_q <= t2_recency_ok;
      end
      if (s3_q.valid) begin
        s4_row_q        <= t3_key_row;
        s4_way_ok_q     <= t3_way_ok;
        s4_parity_err_q <= t3_parity_err;
        s4_raw_valid_q  <= t3_row.valid;
        s4_raw_part_q   <= t3_row.part;
        s4_hit_q        <= tp_repl_hit_t3_i;
        s4_way_q        <= tp_repl_way_t3_i;
      end
    end
  end

  // PARTITION STATE
  logic                               aging_miss;
  // Mask bits of ways that are not built are never read
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PARTS-1:0]               stash_en;
  logic [NUM_PARTS-1:0][    HG_W-1:0] phg;
  logic [NUM_PARTS-1:0]               at_quota;
  logic [NUM_PARTS-1:0]               over_quota;
  logic [NUM_PARTS-1:0]               over_quota_now;
  logic                               quota_stale_q;
  logic                               drain_evict_q;
  logic                               drain_retry_q;
  logic                               boundary_q;

  logic                               hit_commit;
  logic [   PART_W-1:0]               hit_owner;
  logic [     HG_W-1:0]               hit_hg;
  logic                               miss_commit;
  logic                               alloc_commit;
  logic                               victim_dec;
  logic [   PART_W-1:0]               victim_owner;
  logic [ NUM_WAYS-1:0]               removed;
  logic [ NUM_WAYS-1:0][  PART_W-1:0] removed_part;
  logic                               may_inc;
  logic                               may_dec;
  logic [   PART_W-1:0]               may_dec_part;
  logic                               may_dec_many;
  logic                               drain_step;

  lgn_repl_part u_part (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .regs_repl_cfg_i         (regs_repl_cfg_i),
      .regs_repl_end_interval_i(regs_repl_end_interval_i),
      .part_aging_miss_o       (aging_miss),
      .part_way_mask_o         (way_mask),
      .part_stash_en_o         (stash_en),
      .hit_valid_i             (hit_commit),
      .hit_req_part_i          (s4_q.part),
      .hit_owner_i             (hit_owner),
      .hit_hg_i                (hit_hg),
      .miss_valid_i            (miss_commit),
      .miss_part_i             (s4_q.part),
      .occ_inc_valid_i         (alloc_commit),
      .occ_inc_part_i          (s4_q.part),
      .occ_dec_valid_i         (victim_dec),
      .occ_dec_part_i          (victim_owner),
      .occ_removed_i           (removed),
      .occ_removed_part_i      (removed_part),
      .may_inc_valid_i         (may_inc),
      .may_inc_part_i          (s4_q.part),
      .may_dec_valid_i         (may_dec),
      .may_dec_part_i          (may_dec_part),
      .may_dec_many_i          (may_dec_many),
      .choice_part_t3_i        (s3_q.part),
      .part_phg_o              (phg),
      .part_at_quota_o         (at_quota),
      .part_over_quota_o       (over_quota),
      .part_over_quota_now_o   (over_quota_now),
      .part_quota_stale_q_o    (quota_stale_q),
      .part_drain_evict_q_o    (drain_evict_q),
      .part_drain_retry_q_o    (drain_retry_q),
      .part_boundary_q_o       (boundary_q),
      .regs_repl_cnt_valid_i   (regs_repl_cnt_valid_i),
      .regs_repl_cnt_req_i     (regs_repl_cnt_req_i),
      .repl_regs_cnt_valid_o   (repl_regs_cnt_valid_o),
      .repl_regs_cnt_value_o   (repl_regs_cnt_value_o)
  );

  // VICTIM CHOICE
  logic [ WAYS-1:0] eligible_t4;
  logic [ WAYS-1:0] avail_t4;
  logic [ WAYS-1:0] victim_t4;
  logic [WAY_W-1:0] victim_way_t4;

  lgn_repl_victim #(
      .WAYS (WAYS),
      .SET_W(SET_W)
  ) u_victim (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .t3_valid_i     (s3_q.valid),
      .set_t3_i       (s3_q.set),
      .part_t3_i      (s3_q.part),
      .safe_t3_i      (t3_parity_err),
      .valid_t3_i     (t3_key_row.valid),
      .hg_t3_i        (t3_key_row.hg),
      .owner_t3_i     (t3_key_row.part),
      .recency_t3_i   (t3_key_row.recency),
      .ue_t3_i        (tp_repl_tag_ue_t3_i),
      .way_mask_t3_i  (way_mask[s3_q.part][WAYS-1:0]),
      .at_quota_t3_i  (at_quota[s3_q.part]),
      .over_quota_t3_i(over_quota),
      .phg_t3_i       (phg),
      .busy_t3_i      (tp_repl_busy_t3_i),
      .eligible_t4_o  (eligible_t4),
      .avail_t4_o     (avail_t4),
      .victim_t4_o    (victim_t4),
      .victim_way_t4_o(victim_way_t4)
  );

  // T4 BASE ROW
  logic                        t4_hit_write1;
  row_t                        base;
  logic                        t4_parity_err;
  logic [WAYS-1:0]             t4_way_ok;
  logic [WAYS-1:0]             t4_raw_valid;
  logic [WAYS-1:0][PART_W-1:0] t4_raw_part;

  assign t4_hit_write1 = s4_write1_q;
  assign base          = s4_update_q ? update_row_q : s4_row_q;
  assign t4_parity_err = s4_q.valid && s4_parity_err_q && !t4_hit_write1;
  assign t4_way_ok     = t4_hit_write1 ? '1 : s4_way_ok_q;
  assign t4_raw_valid  = s4_update_q ? update_row_q.valid : s4_raw_valid_q;
  assign t4_raw_part   = s4_update_q ? update_row_q.part : s4_raw_part_q;

  // T4 RESULT
  // Every replay term is a flop, so a miss that takes its victim is known without the
  // busy ways of T4.
  logic                   lookup;
  logic                   invalidate;
  logic                   sweep;
  logic                   miss;
  logic                   stash_off;
  logic                   replay_early;
  logic                   no_alloc;
  logic                   takes_victim;
  lgn_tp_out_e            result;
  logic        [WAYS-1:0] ue_clear;

  assign lookup       = s4_q.valid && s4_q.op == TP_OP_REQ;
  assign invalidate   = s4_q.valid && (s4_q.op == TP_OP_FILL_FAIL || s4_q.op == TP_OP_MT_INVAL);
  assign sweep        = s4_q.valid && s4_q.op == TP_OP_SWEEP;
  assign miss         = lookup && !s4_hit_q;
  assign stash_off    = s4_q.kind == KIND_STASH && !stash_en[s4_q.part];
  assign ue_clear     = (s4_q.valid && !sweep) ? (tp_repl_ue_t4_i & ~tp_repl_busy_t4_i) : '0;

  assign replay_early = t4_hit_write1 || boundary_q || quota_stale_q;
  assign no_alloc     = stash_off || eligible_t4 == '0;
  assign takes_victim = !replay_early && !no_alloc && avail_t4 != '0;

  always_comb begin
    if (replay_early) begin
      result = TP_OUT_REPLAY;
    end else if (no_alloc) begin
      result = TP_OUT_NO_ALLOC;
    end else if (takes_victim) begin
      result = TP_OUT_MISS;
    end else if ((eligible_t4 & tp_repl_busy_t4_i) != '0) begin
      result = TP_OUT_SET_WAIT;
    end else begin
      result = TP_OUT_REPLAY;
    end
  end

  assign repl_tp_res_valid_t4_o   = miss;
  assign repl_tp_over_quota_o     = over_quota_now;
  assign repl_tp_drain_evict_t4_o = drain_evict_q;
  assign repl_tp_drain_retry_t4_o = drain_retry_q;
  assign repl_tp_res_t4_o         = result;
  assign repl_tp_way_t4_o         = victim_way_t4;

  // COMMIT
  logic invalidate_commit;
  logic aging;
  logic touch;
  logic write_enable;

  assign hit_commit = lookup && s4_hit_q && !tp_repl_cancel_t4_i;
  assign miss_commit  = miss && !tp_repl_cancel_t4_i
                      && (result == TP_OUT_MISS || result == TP_OUT_NO_ALLOC);
  assign alloc_commit = miss && !tp_repl_cancel_t4_i && result == TP_OUT_MISS;
  assign invalidate_commit = invalidate && s4_hit_q && !tp_repl_cancel_t4_i;
  assign touch = hit_commit || miss_commit;
  assign aging = miss_commit || (hit_commit && !aging_miss);

  assign hit_owner = base.part[s4_way_q];
  assign hit_hg = base.hg[s4_way_q];

  assign write_enable = sweep || t4_parity_err || (ue_clear != '0) || touch || invalidate_commit;

  // OCCUPANCY CHANGES
  assign victim_dec = alloc_commit && |(victim_t4 & base.valid);
  assign victim_owner = base.part[victim_way_t4];

  // Largest change of this operation, for the quota check of the lookup behind it. The
  // tag outcome may still cancel a miss, which is taken as an allocation here. A drain
  // step removes no line unless its own decision lets it evict. The drain flag is read
  // only with the op, because the issue stage passes the maintenance engine's flag with
  // every op.
  assign drain_step = s4_q.op == TP_OP_MT_INVAL && s4_q.drain;
  assign may_inc = miss && takes_victim;
  assign may_dec = (may_inc && |(victim_t4 & base.valid))
                || (invalidate && s4_hit_q && base.valid[s4_way_q]
                    && (!drain_step || drain_evict_q));
  assign may_dec_part = invalidate ? base.part[s4_way_q] : victim_owner;
  assign may_dec_many = ue_clear != '0;

  // Lines removed per way, counted per partition at T5
  always_comb begin
    removed      = '0;
    removed_part = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (ue_clear[way]) begin
        removed[way]      = t4_raw_valid[way] && t4_way_ok[way];
        removed_part[way] = t4_raw_part[way];
      end else begin
        removed[way]      = invalidate_commit && s4_way_q == WAY_BITS'(way) && base.valid[way];
        removed_part[way] = base.part[way];
      end
    end
  end

  // NEW ROW
  row_t next_row;

  always_comb begin
    logic [NUM_PARTS-1:0] shift;
    logic                 found;

    next_row = base;

    for (int unsigned way = 0; way < WAYS; way++) begin
      if (ue_clear[way]) begin
        next_row.valid[way] = 1'b0;
      end
    end
    if (invalidate_commit) begin
      next_row.valid[s4_way_q] = 1'b0;
    end

    // Aging of the requester's other lines
    if (aging) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (next_row.valid[way] && next_row.part[way] == s4_q.part
            && !(hit_commit && s4_way_q == WAY_BITS'(way))
            && next_row.hg[way] != HG_W'(HG_MAX)) begin
          next_row.hg[way] = next_row.hg[way] + HG_W'(1);
        end
      end
    end
    if (hit_commit && hit_owner == s4_q.part) begin
      next_row.hg[s4_way_q] = '0;
    end

    // Requester to the front of the recency list
    found = 1'b0;
    for (int unsigned slot = 0; slot < NUM_PARTS; slot++) begin
      shift[slot] = !found;
      if (base.recency[slot] == s4_q.part) begin
        found = 1'b1;
      end
    end
    if (touch) begin
      for (int unsigned slot = 1; slot < NUM_PARTS; slot++) begin
        if (shift[slot]) begin
          next_row.recency[slot] = base.recency[slot-1];
        end
      end
      next_row.recency[0] = s4_q.part;
    end

    // Insertion
    if (alloc_commit) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (victim_t4[way]) begin
          next_row.valid[way] = 1'b1;
          next_row.part[way]  = s4_q.part;
          next_row.hg[way]    = '0;
        end
      end
    end

    if (sweep) begin
      next_row = sweep_row();
    end
  end

  // The row registers load with every operation at T4, not only with a write, because
  // they are read only behind the registered write flag. This keeps the late write
  // enable off their enable pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write1_q <= '0;
      write2_row_q <= '0;
    end else begin
      write1_q.valid <= write_enable;
      if (s4_q.valid) begin
        write1_q.set <= s4_q.set;
        write1_q.row <= next_row;
      end
      if (write1_q.valid) begin
        write2_row_q <= write1_q.row;
      end
    end
  end

  // The RAM write address loads in every cycle, so it has no hold loop, and it drives only
  // the macro pins. The set of T4 changes only with a valid op, so it equals write1_q.set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_waddr_q <= '0;
    end else begin
      ram_waddr_q <= s4_q.set;
    end
  end

  // The T4 copy has no reset, which also keeps synthesis from merging it with write1_q
  always_ff @(posedge clk_i) begin
    if (s4_q.valid) begin
      update_row_q <= next_row;
    end
  end

  // BYPASS SELECTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_write1_q <= 1'b0;
      s1_write2_q <= 1'b0;
      s2_write1_q <= 1'b0;
      s3_write1_q <= 1'b0;
      s4_write1_q <= 1'b0;
    end else begin
      s1_write1_q <= tp_repl_valid_i && write_enable && tp_repl_match_set_i == s4_q.set;
      s1_write2_q <= tp_repl_valid_i && write1_q.valid && tp_repl_match_set_i == write1_q.set;
      s2_write1_q <= s1_q.valid && write_enable && s1_q.set == s4_q.set;
      s3_write1_q <= s2_q.valid && write_enable && s2_q.set == s4_q.set;
      s4_write1_q <= s3_q.valid && write_enable && s3_q.set == s4_q.set;
    end
  end

  // The merge select copy loads only with a valid T3 stage, which keeps synthesis from
  // merging it with s4_write1_q. Its value matters only while T4 holds an operation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_update_q <= 1'b0;
    end else if (s3_q.valid) begin
      s4_update_q <= write_enable && s3_q.set == s4_q.set;
    end
  end

  // PARITY ERROR EVENT
  always_comb begin
    repl_tp_err_t4_o = '0;
    if (t4_parity_err) begin
      repl_tp_err_t4_o.valid = 1'b1;
      repl_tp_err_t4_o.code  = ERR_REPL_PARITY;
      for (int unsigned way = WAYS; way > 0; way--) begin
        if (!s4_way_ok_q[way-1]) begin
          repl_tp_err_t4_o.info[WAY_W-1:0] = WAY_W'(way - 1);
        end
      end
      repl_tp_err_t4_o.info[8+:SET_W] = s4_q.set;
    end
  end

endmodule
