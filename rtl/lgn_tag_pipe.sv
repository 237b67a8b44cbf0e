// Tag pipeline of one slice: lookup, set hazards, outcome and replacement.
module lgn_tag_pipe
  import lgn_pkg::*;
#(
    parameter int unsigned WAYS = NUM_WAYS,
    parameter int unsigned SETS = DEFAULT_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE SOURCES
    input  logic          [NUM_CLASSES-1:0]            ing_tp_head_valid_i,
    input  logic          [NUM_CLASSES-1:0][TRK_W-1:0] ing_tp_head_trk_i,
    output logic          [NUM_CLASSES-1:0]            tp_ing_head_pop_o,
    input  logic                                       trk_tp_wake_valid_i,
    input  logic          [      TRK_W-1:0]            trk_tp_wake_trk_i,
    input  lgn_tp_op_e                                 trk_tp_wake_op_i,
    input  lgn_trk_attr_t                              trk_tp_wake_attr_i,
    input  logic                                       trk_tp_withhold_i,
    output logic                                       tp_trk_wake_pop_o,
    output logic          [      TRK_W-1:0]            tp_trk_attr_trk_o,
    input  lgn_trk_attr_t                              trk_tp_attr_i,
    output logic          [      TRK_W-1:0]            tp_trk_repair_trk_o,
    // Only the line, partition and kind of a repair holder are needed
    // verilator lint_off UNUSEDSIGNAL
    input  lgn_trk_attr_t                              trk_tp_repair_attr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       mt_tp_req_valid_i,
    output logic                                       tp_mt_req_ready_o,
    input  lgn_mt_req_t                                mt_tp_req_i,
    output logic          [  NUM_PARTS-1:0]            tp_mt_over_quota_o,

    // ADDRESS CAM AND BUSY WAYS
    output logic                                      tp_trk_cam_valid_o,
    output logic         [LINE_ADDR_W-1:0]            tp_trk_cam_line_o,
    output logic         [      TRK_W-1:0]            tp_trk_cam_trk_o,
    // The tracker itself waits for victim capture, so victim_captured is not read here
    // verilator lint_off UNUSEDSIGNAL
    input  lgn_cam_rsp_t                              trk_tp_cam_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [LINE_ADDR_W-1:0]            tp_trk_busy_line_o,
    // Entries at WAYS and above belong to ways that are not built
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [   NUM_WAYS-1:0]            trk_tp_busy_ways_i,
    input  logic         [   NUM_WAYS-1:0][TRK_W-1:0] trk_tp_busy_trk_i,
    // verilator lint_on UNUSEDSIGNAL

    // OUTCOME AND DATA ARRAY
    output logic                        tp_out_valid_o,
    output lgn_tp_out_t                 tp_out_o,
    output logic                        tp_da_req_valid_o,
    output lgn_da_req_t                 tp_da_req_o,
    output logic        [NUM_BANKS-1:0] tp_da_claim_banks_o,  // banks the T4 op may use
    output logic                        tp_da_claim_write_o,  // the T4 op may write data
    input  logic                        da_tp_full_i,
    input  logic        [NUM_PORTS-1:0] rsp_tp_can_rsv_i,
    output logic                        tp_rsp_rsv_valid_o,
    output logic        [   PORT_W-1:0] tp_rsp_rsv_port_o,
    output logic                        tp_rsp_rel_valid_o,
    output logic        [   PORT_W-1:0] tp_rsp_rel_port_o,
    output logic        [          1:0] tp_rsp_rel_count_o,

    // SEARCH KEYS FOR THE TRACKERS AT T4
    output logic [LINE_ADDR_W-1:0] tp_trk_look_line_t4_o,
    output logic [      TRK_W-1:0] tp_trk_vic_link_t4_o,

    // REGISTERS
    input  lgn_part_cfg_t             regs_tp_cfg_i,
    input  logic                      regs_tp_end_interval_i,
    input  logic                      regs_tp_cnt_valid_i,
    input  lgn_cnt_req_t              regs_tp_cnt_req_i,
    output logic                      tp_regs_cnt_valid_o,
    output logic          [CNT_W-1:0] tp_regs_cnt_value_o,
    output lgn_err_evt_t              tp_err_o
);

  // SIZE LIMITS
  if (size_problem(SETS, WAYS, NUM_TRK) != "") begin : g_size_check
    $error("%s", size_problem(SETS, WAYS, NUM_TRK));
  end

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned TAG_CHECK_W = 7;
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned TAG_DATA_W = TAG_W + 2 + PART_W;
  localparam int unsigned TAG_CODE_W = TAG_DATA_W + TAG_CHECK_W;
  localparam int unsigned RAM_ID = 0;  // fault-injection numbering

  typedef struct packed {
    logic              valid;
    logic              dirty;
    logic [PART_W-1:0] owner;
    logic [TAG_W-1:0]  tag;
  } entry_t;

  typedef struct packed {
    entry_t [WAYS-1:0] entry;
    logic [WAYS-1:0]   bad;    // uncorrectable, or kept poisoned for a later repair
  } row_t;

  typedef struct packed {
    logic             valid;
    lgn_tp_op_e       op;
    logic [TRK_W-1:0] trk;
    lgn_trk_attr_t    attr;
    logic [WAY_W-1:0] mt_way;
    logic             mt_by_addr;
    logic             mt_by_part;
    logic             mt_drain;
    logic             rsv;
  } op_t;

  // Line chains, write-backs and allocation ends made by outcomes that the CAM or the
  // busy-way query has not seen yet
  typedef struct packed {
    logic             chain;
    logic [TRK_W-1:0] chain_link;   // tail of the line's chain
    logic             block;        // install that rewrote the line's entry
    logic             victim;
    logic [TRK_W-1:0] victim_link;
    logic             set_end;      // allocation of the set ended after the busy-way query
    logic             own_entry;    // the op's tracker holds the line entry
  } hazard_t;

  typedef struct packed {
    logic                   valid;
    logic                   tag_write;
    logic [SET_W-1:0]       set;
    row_t                   row;
    logic [WAYS-1:0]        changed;       // ways whose line or valid bit changed
    logic                   repair;
    logic [WAY_W-1:0]       repair_way;
    logic [TRK_W-1:0]       repair_trk;
    logic                   alloc;
    logic [WAY_W-1:0]       alloc_way;
    logic                   new_tail;
    logic                   block;
    logic                   alloc_end;
    logic [LINE_ADDR_W-1:0] line;
    logic [TRK_W-1:0]       trk;
    logic                   victim_enter;
    logic [LINE_ADDR_W-1:0] victim_line;
  } result_t;

  typedef struct packed {
    logic ce;
    logic ue;
    logic [WAY_W-1:0] ce_way;
    logic [WAY_W-1:0] ue_way;
  } tag_err_t;

  // Helpers take whole line addresses and whole stage records
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction

  // The newest outcome wins. The end of an allocation decided in the T0 cycle is already
  // in the busy-way query at T2, so only the later ones are taken.
  function automatic hazard_t check_hazard(input hazard_t hazard, input op_t op,
                                           input result_t result, input logic take_ends);
    hazard_t next;
    next = hazard;
    if (result.valid && op.valid && op.op == TP_OP_REQ) begin
      if (result.new_tail && result.line == op.attr.line) begin
        next.chain      = 1'b1;
        next.chain_link = result.trk;
      end
      if (result.block && result.line == op.attr.line) begin
        next.block = 1'b1;
      end
      if (result.victim_enter && result.victim_line == op.attr.line) begin
        next.victim      = 1'b1;
        next.victim_link = result.trk;
      end
      if (take_ends && result.alloc_end && result.set == set_of(op.attr.line)) begin
        next.set_end = 1'b1;
      end
    end
    return next;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  result_t                   result_q;
  result_t                   result;
  // Row writes and allocations of the outcome one cycle ahead, decided against the set
  // of the op behind it, so that every stage reads its select from a flop
  logic          [      4:1] merge_q;
  logic                      t3_result1_busy_q;
  logic                      t3_result2_busy_q;
  logic                      t4_result1_busy_q;
  logic          [ WAYS-1:0] result2_alloc_q;  // allocation two outcomes back, by way
  logic          [SET_W-1:0] result2_set_q;
  logic          [TRK_W-1:0] result2_trk_q;
  logic                      issue_hold;
  logic                      replay_mark_q;  // T5 replay of a replacement replay
  logic                      front_busy;

  // ISSUE
  logic                      issue_valid;
  lgn_tp_op_e                issue_op;
  logic          [TRK_W-1:0] issue_trk;
  lgn_trk_attr_t             issue_attr;
  logic          [WAY_W-1:0] issue_mt_way;
  logic                      issue_mt_by_addr;
  logic                      issue_mt_by_part;
  logic                      issue_mt_drain;
  logic                      issue_rsv;

  lgn_tag_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .hold_i             (issue_hold),
      .withhold_i         (trk_tp_withhold_i),
      .ing_tp_head_valid_i(ing_tp_head_valid_i),
      .ing_tp_head_trk_i  (ing_tp_head_trk_i),
      .tp_ing_head_pop_o  (tp_ing_head_pop_o),
      .trk_tp_wake_valid_i(trk_tp_wake_valid_i),
      .trk_tp_wake_trk_i  (trk_tp_wake_trk_i),
      .trk_tp_wake_op_i   (trk_tp_wake_op_i),
      .trk_tp_wake_attr_i (trk_tp_wake_attr_i),
      .tp_trk_wake_pop_o  (tp_trk_wake_pop_o),
      .mt_tp_req_valid_i  (mt_tp_req_valid_i),
      .tp_mt_req_ready_o  (tp_mt_req_ready_o),
      .mt_tp_req_i        (mt_tp_req_i),
      .replay_mark_valid_i(replay_mark_q),
      .replay_mark_trk_i  (result_q.trk),
      .front_busy_i       (front_busy),
      .tp_trk_attr_trk_o  (tp_trk_attr_trk_o),
      .trk_tp_attr_i      (trk_tp_attr_i),
      .da_tp_full_i       (da_tp_full_i),
      .rsp_tp_can_rsv_i   (rsp_tp_can_rsv_i),
      .tp_rsp_rsv_valid_o (tp_rsp_rsv_valid_o),
      .tp_rsp_rsv_port_o  (tp_rsp_rsv_port_o),
      .issue_valid_o      (issue_valid),
      .issue_op_o         (issue_op),
      .issue_trk_o        (issue_trk),
      .issue_attr_o       (issue_attr),
      .issue_mt_way_o     (issue_mt_way),
      .issue_mt_by_addr_o (issue_mt_by_addr),
      .issue_mt_by_part_o (issue_mt_by_part),
      .issue_mt_drain_o   (issue_mt_drain),
      .issue_rsv_o        (issue_rsv)
  );

  // ISSUE REGISTER
  // The chosen operation is registered before it addresses the tag RAM, the replacement
  // RAM and the CAM, which keeps the bank queue counts and the attribute lookup out of
  // the RAM address. A row write takes the RAM first and holds the registered op. The
  // arbiter also waits for a repair write, although the repair no longer reads its holder
  // through the attribute port, so that the issue cycles stay as they were.
  op_t  issue_stage;
  op_t  req_q;
  logic t0_valid;

  always_comb begin
    issue_stage            = '0;
    issue_stage.valid      = issue_valid;
    issue_stage.op         = issue_op;
    issue_stage.trk        = issue_trk;
    issue_stage.attr       = issue_attr;
    issue_stage.mt_way     = issue_mt_way;
    issue_stage.mt_by_addr = issue_mt_by_addr;
    issue_stage.mt_by_part = issue_mt_by_part;
    // The arbiter passes the engine's drain flag with every op, so only the engine's
    // invalidate steps keep it
    issue_stage.mt_drain   = issue_mt_drain && issue_op == TP_OP_MT_INVAL;
    issue_stage.rsv        = issue_rsv;
  end

  assign t0_valid   = req_q.valid && !result_q.tag_write;
  assign issue_hold = result_q.tag_write && (req_q.valid || result_q.repair);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (issue_valid) begin
      req_q <= issue_stage;
    end else if (t0_valid) begin
      req_q.valid <= 1'b0;
    end
  end

  // RAM ADDRESS REGISTERS
  // The T0 set index of both RAMs is chosen a cycle early and held in registers of its
  // own, so the macro address pins see no select and no share of the CAM line fanout.
  logic [SET_W-1:0] next_req_set;
  logic [SET_W-1:0] tag_addr_q;
  logic [SET_W-1:0] repl_addr_q;
  logic [SET_W-1:0] repl_match_set_q;  // set of req_q for the replacement bypass compares

  assign next_req_set = issue_valid ? set_of(issue_attr.line) : set_of(req_q.attr.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_addr_q  <= '0;
      repl_addr_q <= '0;
    end else begin
      tag_addr_q  <= result.tag_write ? result.set : next_req_set;
      repl_addr_q <= next_req_set;
    end
  end

  // A third copy of the set, loaded with req_q, keeps the replacement unit's set compares
  // off the macro address pins. It has no reset, so synthesis does not merge it with
  // req_q, and it is read only with a valid req_q.
  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      repl_match_set_q <= set_of(issue_attr.line);
    end
  end

  assign tp_trk_cam_valid_o = t0_valid && req_q.op == TP_OP_REQ;
  assign tp_trk_cam_line_o  = req_q.attr.line;
  assign tp_trk_cam_trk_o   = req_q.trk;

  // TAG RAM
  // A row write is the T0 slot after the outcome that built it. The one entry to repair
  // is rebuilt here from its holder's attributes, and other bad entries are written as
  // poison so that they stay unusable.
  logic [WAYS-1:0][TAG_CODE_W-1:0] write_code;
  logic [WAYS-1:0][TAG_CODE_W-1:0] read_code;
  logic [LINE_ADDR_W-1:0] repair_line_q;  // repair holder, registered with the result
  logic [PART_W-1:0] repair_part_q;
  lgn_kind_e repair_kind_q;

  for (genvar way = 0; way < WAYS; way++) begin : g_encode
    entry_t entry;
    logic   repair;

    assign repair = result_q.repair && result_q.repair_way == WAY_W'(way);

    always_comb begin
      entry = result_q.row.entry[way];
      if (repair) begin
        entry.valid = 1'b1;
        entry.dirty = repair_kind_q != KIND_READ;
        entry.owner = repair_part_q;
        entry.tag   = tag_of(repair_line_q);
      end
    end

    lgn_secded_enc #(
        .DATA_W (TAG_DATA_W),
        .CHECK_W(TAG_CHECK_W)
    ) u_enc (
        .data_i  (entry),
        .poison_i(result_q.row.bad[way] && !repair),
        .code_o  (write_code[way])
    );
  end

  // A sweep writes its row at T0. An all-zero entry is invalid with good check bits,
  // so the sweep needs no read and covers one set per cycle.
  logic t0_sweep;

  assign t0_sweep = t0_valid && req_q.op == TP_OP_SWEEP;

  lgn_ram_sp #(
      .DEPTH     (SETS),
      .WIDTH     (WAYS * TAG_CODE_W),
      .RAM_ID    (RAM_ID),
      .HOLD_RDATA(1'b0)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (result_q.tag_write || t0_valid),
      .we_i   (result_q.tag_write || t0_sweep),
      .addr_i (tag_addr_q),
      .wdata_i(result_q.tag_write ? write_code : '0),
      .rdata_o(read_code)
  );

  // PIPELINE REGISTERS
  op_t                                 s1_q;
  op_t                                 s2_q;
  op_t                                 s3_q;
  // The walk mode of a maintenance op is not needed at T4
  // verilator lint_off UNUSEDSIGNAL
  op_t                                 s4_q;
  // verilator lint_on UNUSEDSIGNAL

  hazard_t                             s2_hazard_q;
  hazard_t                             s3_hazard_q;
  hazard_t                             s4_hazard_q;

  logic     [WAYS-1:0][TAG_CODE_W-1:0] s2_code_q;
  logic                                s2_from_ram_q;

  row_t                                s3_row_q;
  logic                                s3_ce_q;
  tag_err_t                            s3_err_q;
  logic                                s3_hit_q;
  logic     [WAYS-1:0]                 s3_match_q;
  logic     [WAYS-1:0]                 s3_busy_q;
  logic     [WAYS-1:0][     TRK_W-1:0] s3_busy_trk_q;

  row_t                                s4_row_q;
  logic                                s4_ce_q;
  tag_err_t                            s4_err_q;
  logic                                s4_hit_q;
  logic     [WAYS-1:0]                 s4_match_q;
  logic                                s4_stale_q;
  logic     [WAYS-1:0]                 s4_busy_q;
  logic     [WAYS-1:0][     TRK_W-1:0] s4_busy_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s1_q.valid <= t0_valid;
      s2_q.valid <= s1_q.valid;
      s3_q.valid <= s2_q.valid;
      s4_q.valid <= s3_q.valid;
      if (t0_valid) begin
        s1_q <= req_q;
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

  // DATA ARRAY CLAIM
  // Both beats of the set for any op whose outcome can read a victim, so that the data
  // array accepts tracker and scrub ops against flops rather than against the outcome.
  logic [NUM_BANKS-1:0] claim_banks;
  logic                 claim_write;

  always_comb begin
    claim_banks = '0;
    claim_write = 1'b0;
    if (s3_q.valid && (s3_q.op inside {TP_OP_REQ, TP_OP_MT_CLEAN, TP_OP_MT_INVAL})) begin
      for (int beat = 0; beat < NUM_BEATS; beat++) begin
        claim_banks[beat*2+int'(s3_q.attr.line[0])] = 1'b1;
      end
      claim_write = s3_q.op == TP_OP_REQ && s3_q.attr.kind != KIND_READ;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_da_claim_banks_o <= '0;
      tp_da_claim_write_o <= 1'b0;
    end else if (s3_q.valid || s4_q.valid) begin
      tp_da_claim_banks_o <= claim_banks;
      tp_da_claim_write_o <= claim_write;
    end
  end

  // T1
  // The write of the previous outcome lands in this cycle, after this op read the row.
  logic    t1_merge;
  hazard_t t1_hazard;

  assign t1_merge  = merge_q[1];
  assign t1_hazard = check_hazard('0, s1_q, result_q, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_code_q     <= '0;
      s2_from_ram_q <= 1'b0;
      s2_hazard_q   <= '0;
    end else if (s1_q.valid) begin
      s2_code_q     <= t1_merge ? write_code : read_code;
      s2_from_ram_q <= !t1_merge;
      s2_hazard_q   <= t1_hazard;
    end
  end

  // T2 CORRECTION AND COMPARE
  logic                                t2_merge;
  logic     [WAYS-1:0][TAG_CODE_W-1:0] t2_code;
  logic     [WAYS-1:0][TAG_DATA_W-1:0] t2_data;
  logic     [WAYS-1:0]                 t2_ce;
  logic     [WAYS-1:0]                 t2_ue;
  logic     [WAYS-1:0]                 t2_bad;
  logic     [WAYS-1:0]                 t2_match;
  row_t                                t2_row;
  logic                                t2_from_ram;
  tag_err_t                            t2_err;
  hazard_t                             t2_hazard;

  assign t2_merge    = merge_q[2];
  assign t2_code     = t2_merge ? write_code : s2_code_q;
  assign t2_from_ram = s2_from_ram_q && !t2_merge;

  lgn_tag_check #(
      .WAYS (WAYS),
      .SET_W(SET_W)
  ) u_check (
      .row_code_i(t2_code),
      .tag_i     (tag_of(s2_q.attr.line)),
      .row_data_o(t2_data),
      .ce_o      (t2_ce),
      .ue_o      (t2_ue),
      .bad_o     (t2_bad),
      .match_o   (t2_match)
  );

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t2_row.entry[way] = t2_data[way];
    end
    t2_row.bad    = t2_bad;

    t2_err        = '0;
    t2_err.ce     = t2_from_ram && (t2_ce != '0);
    t2_err.ue     = t2_from_ram && (t2_ue != '0);
    t2_err.ce_way = lowest_way(NUM_WAYS'(t2_ce));
    t2_err.ue_way = lowest_way(NUM_WAYS'(t2_ue));

    // The CAM answers for outcomes before this op's T0 cycle, the forwarded ones are newer
    t2_hazard     = check_hazard(s2_hazard_q, s2_q, result_q, 1'b1);
    if (!t2_hazard.chain && s2_q.op == TP_OP_REQ && trk_tp_cam_i.line_hit) begin
      t2_hazard.chain      = 1'b1;
      t2_hazard.chain_link = trk_tp_cam_i.line_tail;
    end
    t2_hazard.own_entry = s2_q.op == TP_OP_REQ && trk_tp_cam_i.own_entry;
    if (!t2_hazard.victim && s2_q.op == TP_OP_REQ && trk_tp_cam_i.victim_hit) begin
      t2_hazard.victim      = 1'b1;
      t2_hazard.victim_link = trk_tp_cam_i.victim_trk;
    end
  end

  // The busy ways of the set are queried here and registered, with the trackers state
  // left by the outcomes decided up to this op's T0 cycle.
  assign tp_trk_busy_line_o = s2_q.attr.line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_row_q      <= '0;
      s3_ce_q       <= 1'b0;
      s3_err_q      <= '0;
      s3_hit_q      <= 1'b0;
      s3_match_q    <= '0;
      s3_hazard_q   <= '0;
      s3_busy_q     <= '0;
      s3_busy_trk_q <= '0;
    end else if (s2_q.valid) begin
      s3_row_q      <= t2_row;
      s3_ce_q       <= t2_err.ce;
      s3_err_q      <= t2_err;
      s3_hit_q      <= t2_match != '0;
      s3_match_q    <= t2_match;
      s3_hazard_q   <= t2_hazard;
      s3_busy_q     <= trk_tp_busy_ways_i[WAYS-1:0];
      s3_busy_trk_q <= trk_tp_busy_trk_i[WAYS-1:0];
    end
  end

  // T3 TARGET WAY AND BUSY QUERY
  logic                   t3_merge;
  row_t                   t3_row;
  hazard_t                t3_hazard;
  logic    [    WAYS-1:0] t3_target;
  logic                   t3_found;
  logic    [WAY_BITS-1:0] t3_way;
  logic                   t3_stale;
  logic                   t3_repl_hit;

  assign t3_merge  = merge_q[3];
  assign t3_row    = t3_merge ? result_q.row : s3_row_q;
  assign t3_hazard = check_hazard(s3_hazard_q, s3_q, result_q, 1'b1);

  // Allocations of the two outcomes since the query are added one way each, with their
  // trackers, from the outcome registers.
  logic [WAYS-1:0]            t3_busy;
  logic [WAYS-1:0][TRK_W-1:0] t3_busy_trk;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t3_busy[way]     = s3_busy_q[way];
      t3_busy_trk[way] = s3_busy_trk_q[way];
      if (t3_result1_busy_q && result_q.alloc_way == WAY_W'(way)) begin
        t3_busy[way]     = 1'b1;
        t3_busy_trk[way] = result_q.trk;
      end
      if (t3_result2_busy_q && result2_alloc_q[way]) begin
        t3_busy[way]     = 1'b1;
        t3_busy_trk[way] = result2_trk_q;
      end
    end
  end

  // A failed fill or an install finds its way through its own allocation, which stays busy
  // until this op, so an unreadable or repaired tag entry cannot hide it.
  logic [WAYS-1:0] t3_own_busy;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t3_own_busy[way] = t3_busy[way] && t3_busy_trk[way] == s3_q.trk;
    end
  end

  always_comb begin
    t3_target = s3_match_q;
    if (s3_q.op inside {TP_OP_MT_CLEAN, TP_OP_MT_INVAL, TP_OP_MT_SCRUB} && !s3_q.mt_by_addr) begin
      t3_target = WAYS'(1) << s3_q.mt_way;
    end
    if (s3_q.op inside {TP_OP_FILL_FAIL, TP_OP_INSTALL}) begin
      t3_target = t3_own_busy;
    end
    t3_found = t3_target != '0;
    t3_way   = WAY_BITS'(lowest_way(NUM_WAYS'(t3_target)));
    t3_stale = t3_merge && ((result_q.changed & t3_target) != '0);

    unique case (s3_q.op)
      TP_OP_REQ:       t3_repl_hit = s3_hit_q;
      TP_OP_FILL_FAIL: t3_repl_hit = t3_found;
      TP_OP_MT_INVAL:  t3_repl_hit = t3_found && t3_row.entry[t3_way].valid && !t3_row.bad[t3_way];
      default:         t3_repl_hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_row_q      <= '0;
      s4_ce_q       <= 1'b0;
      s4_err_q      <= '0;
      s4_hit_q      <= 1'b0;
      s4_match_q    <= '0;
      s4_stale_q    <= 1'b0;
      s4_busy_q     <= '0;
      s4_busy_trk_q <= '0;
      s4_hazard_q   <= '0;
    end else if (s3_q.valid) begin
      s4_row_q      <= t3_row;
      s4_ce_q       <= s3_ce_q && !t3_merge;
      s4_err_q      <= t3_merge ? '0 : s3_err_q;
      s4_hit_q      <= t3_found;
      s4_match_q    <= t3_target;
      s4_stale_q    <= t3_stale;
      s4_busy_q     <= t3_busy;
      s4_busy_trk_q <= t3_busy_trk;
      s4_hazard_q   <= check_hazard(t3_hazard, s3_q, result, 1'b1);
    end
  end

  // REPLACEMENT
  logic                                 t4_merge;
  row_t                                 base;
  logic         [ WAYS-1:0]             busy;
  logic                                 repl_res_valid;
  lgn_tp_out_e                          repl_res;
  logic         [WAY_W-1:0]             repl_way;
  lgn_err_evt_t                         repl_err;
  logic                                 repl_cancel;
  logic                                 drain_evict;
  logic                                 drain_retry;
  logic         [ WAYS-1:0]             t3_tag_valid;
  logic         [ WAYS-1:0][PART_W-1:0] t3_tag_owner;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t3_tag_valid[way] = t3_row.entry[way].valid && !t3_row.bad[way];
      t3_tag_owner[way] = t3_row.entry[way].owner;
    end
  end

  lgn_repl #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_repl (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .tp_repl_valid_i         (t0_valid),
      .tp_repl_set_i           (repl_addr_q),
      .tp_repl_match_set_i     (repl_match_set_q),
      .tp_repl_op_i            (req_q.op),
      .tp_repl_drain_i         (req_q.mt_drain),
      .tp_repl_part_i          (req_q.attr.part),
      .tp_repl_kind_i          (req_q.attr.kind),
      .tp_repl_hit_t3_i        (t3_repl_hit),
      .tp_repl_way_t3_i        (t3_way),
      .tp_repl_tag_valid_t3_i  (t3_tag_valid),
      .tp_repl_tag_owner_t3_i  (t3_tag_owner),
      .tp_repl_tag_ue_t3_i     (t3_row.bad),
      .tp_repl_busy_t3_i       (t3_busy),
      .tp_repl_busy_t4_i       (busy),
      .tp_repl_ue_t4_i         (base.bad),
      .tp_repl_cancel_t4_i     (repl_cancel),
      .repl_tp_res_valid_t4_o  (repl_res_valid),
      .repl_tp_res_t4_o        (repl_res),
      .repl_tp_way_t4_o        (repl_way),
      .repl_tp_err_t4_o        (repl_err),
      .repl_tp_over_quota_o    (tp_mt_over_quota_o),
      .repl_tp_drain_evict_t4_o(drain_evict),
      .repl_tp_drain_retry_t4_o(drain_retry),
      .regs_repl_cfg_i         (regs_tp_cfg_i),
      .regs_repl_end_interval_i(regs_tp_end_interval_i),
      .regs_repl_cnt_valid_i   (regs_tp_cnt_valid_i),
      .regs_repl_cnt_req_i     (regs_tp_cnt_req_i),
      .repl_regs_cnt_valid_o   (tp_regs_cnt_valid_o),
      .repl_regs_cnt_value_o   (tp_regs_cnt_value_o)
  );

  // T4 BASE ROW AND BUSY WAYS
  logic    [SET_W-1:0] s4_set;
  hazard_t             t4_hazard;
  logic                t4_stale;

  assign s4_set    = set_of(s4_q.attr.line);
  assign t4_merge  = merge_q[4];
  assign base      = t4_merge ? result_q.row : s4_row_q;
  assign t4_hazard = s4_hazard_q;
  assign t4_stale  = s4_stale_q || (t4_merge && ((result_q.changed & s4_match_q) != '0));

  // The allocation of the outcome one cycle ahead is added here with its tracker
  logic [WAYS-1:0][TRK_W-1:0] t4_busy_trk;

  logic [WAY_BITS-1:0] result1_alloc_index;

  assign result1_alloc_index = result_q.alloc_way[WAY_BITS-1:0];

  always_comb begin
    busy        = s4_busy_q;
    t4_busy_trk = s4_busy_trk_q;
    if (t4_result1_busy_q) begin
      busy[result1_alloc_index]        = 1'b1;
      t4_busy_trk[result1_alloc_index] = result_q.trk;
    end
  end

  // A maintenance step that meets a busy way links its revisit to the allocation holding it
  logic [WAY_BITS-1:0] t4_way;
  logic [   TRK_W-1:0] busy_trk;
  logic                t4_chain;

  assign t4_way   = WAY_BITS'(lowest_way(NUM_WAYS'(s4_match_q)));
  assign busy_trk = busy[t4_way] ? t4_busy_trk[t4_way] : s4_q.trk;

  // A tracker that holds its line entry is the head of its chain, so it never joins
  assign t4_chain = t4_hazard.chain && !t4_hazard.own_entry;

  // T4 OUTCOME AND NEW TAG ROW
  lgn_tp_out_e                             outcome;
  logic                                    victim_wb;
  logic        [TAG_W-1:0]                 victim_tag;
  logic        [ WAYS-1:0][TAG_DATA_W-1:0] next_entry;
  logic        [ WAYS-1:0]                 next_bad;
  row_t                                    next_row;
  logic        [ WAYS-1:0]                 changed;
  logic                                    row_change;
  logic                                    repair;
  logic        [WAY_W-1:0]                 repair_way;

  lgn_tag_outcome #(
      .WAYS (WAYS),
      .SET_W(SET_W)
  ) u_outcome (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (s4_q.valid),
      .trk_i             (s4_q.trk),
      .rsv_i             (s4_q.rsv),
      .op_i              (s4_q.op),
      .attr_i            (s4_q.attr),
      .mt_way_i          (s4_q.mt_way),
      .mt_by_part_i      (s4_q.mt_by_part),
      .mt_drain_i        (s4_q.mt_drain),
      .drain_evict_i     (drain_evict),
      .drain_retry_i     (drain_retry),
      .base_entry_i      (base.entry),
      .base_bad_i        (base.bad),
      .busy_i            (busy),
      .match_i           (s4_match_q),
      .hit_i             (s4_hit_q),
      .stale_i           (t4_stale),
      .merge_i           (t4_merge),
      .chain_i           (t4_chain),
      .chain_link_i      (t4_hazard.chain_link),
      .block_i           (t4_hazard.block),
      .set_end_i         (t4_hazard.set_end),
      .victim_i          (t4_hazard.victim),
      .victim_link_i     (t4_hazard.victim_link),
      .busy_trk_i        (busy_trk),
      .repl_valid_i      (repl_res_valid),
      .repl_res_i        (repl_res),
      .repl_way_i        (repl_way),
      .repl_cancel_o     (repl_cancel),
      .outcome_o         (outcome),
      .victim_wb_o       (victim_wb),
      .victim_tag_o      (victim_tag),
      .next_entry_o      (next_entry),
      .next_bad_o        (next_bad),
      .changed_o         (changed),
      .row_change_o      (row_change),
      .repair_o          (repair),
      .repair_way_o      (repair_way),
      .ce_i              (s4_err_q.ce),
      .ce_way_i          (s4_err_q.ce_way),
      .ue_i              (s4_err_q.ue),
      .ue_way_i          (s4_err_q.ue_way),
      .repl_err_i        (repl_err),
      .tp_out_valid_o    (tp_out_valid_o),
      .tp_out_o          (tp_out_o),
      .tp_da_req_valid_o (tp_da_req_valid_o),
      .tp_da_req_o       (tp_da_req_o),
      .tp_rsp_rel_valid_o(tp_rsp_rel_valid_o),
      .tp_rsp_rel_port_o (tp_rsp_rel_port_o),
      .tp_rsp_rel_count_o(tp_rsp_rel_count_o),
      .tp_err_o          (tp_err_o)
  );

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      next_row.entry[way] = next_entry[way];
    end
    next_row.bad = next_bad;
  end

  // The trackers search their write-backs with the lookup's line and victim holder straight
  // from these registers. The outcome's own line and link are chosen late in T4.
  assign tp_trk_look_line_t4_o = s4_q.attr.line;
  assign tp_trk_vic_link_t4_o  = t4_hazard.victim_link;

  // RESULT REGISTER
  // The repair holder's attributes are read at T4 through a port of their own and
  // registered with the result, so the row encoder starts from flops.
  assign tp_trk_repair_trk_o = result.repair_trk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_line_q <= '0;
      repair_part_q <= '0;
      repair_kind_q <= KIND_READ;
    end else if (s4_q.valid && result.repair) begin
      repair_line_q <= trk_tp_repair_attr_i.line;
      repair_part_q <= trk_tp_repair_attr_i.part;
      repair_kind_q <= trk_tp_repair_attr_i.kind;
    end
  end

  always_comb begin
    result = '0;
    result.valid = s4_q.valid;
    result.set = s4_set;
    result.row = next_row;
    result.changed = changed;
    result.repair = repair;
    result.repair_way = repair_way;
    result.repair_trk = t4_busy_trk[repair_way[WAY_BITS-1:0]];
    result.tag_write = s4_q.valid && s4_q.op != TP_OP_SWEEP &&
        (s4_ce_q || row_change || repair || changed != '0);
    result.alloc = s4_q.valid && outcome == TP_OUT_MISS;
    result.alloc_way = repl_way;
    result.line = s4_q.attr.line;
    result.trk = s4_q.trk;
    result.new_tail = s4_q.valid && s4_q.op == TP_OP_REQ && !t4_hazard.own_entry &&
        (outcome inside {TP_OUT_PARKED, TP_OUT_SET_WAIT, TP_OUT_NO_ALLOC, TP_OUT_VIC_WAIT,
                         TP_OUT_MISS, TP_OUT_REPLAY});
    // A lookup of the line behind an install that rewrote its entry may have read the
    // unreadable entry as a miss. It is replayed, because the install holds no line entry
    // to join.
    result.block = s4_q.valid && s4_q.op == TP_OP_INSTALL && changed != '0;
    result.alloc_end = s4_q.valid && (s4_q.op inside {TP_OP_INSTALL, TP_OP_FILL_FAIL});
    result.victim_enter = s4_q.valid && victim_wb;
    result.victim_line = {victim_tag, s4_set};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q        <= '0;
      result2_alloc_q <= '0;
      result2_set_q   <= '0;
      result2_trk_q   <= '0;
    end else begin
      result_q.valid     <= result.valid;
      result_q.tag_write <= result.tag_write;
      if (s4_q.valid) begin
        result_q <= result;
      end
      if (result_q.valid || result2_alloc_q != '0) begin
        result2_alloc_q <= (result_q.valid && result_q.alloc) ?
            (WAYS'(1) << result_q.alloc_way) : '0;
        result2_set_q <= result_q.set;
        result2_trk_q <= result_q.trk;
      end
    end
  end

  // QUOTA REPLAY MARK
  // Any replay whose replacement result was a replay marks the tracker, which covers every
  // replay for stale quota flags without a flag of its own from the replacement unit.
  assign front_busy = req_q.valid || s1_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_mark_q <= 1'b0;
    end else begin
      replay_mark_q <= s4_q.valid && s4_q.op == TP_OP_REQ && outcome == TP_OUT_REPLAY
                    && repl_res_valid && repl_res == TP_OUT_REPLAY;
    end
  end

  // EARLY SELECTS
  logic [SET_W-1:0] result2_set_next;

  assign result2_set_next = (result_q.valid || result2_alloc_q != '0) ? result_q.set : result2_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q           <= '0;
      t3_result1_busy_q <= 1'b0;
      t3_result2_busy_q <= 1'b0;
      t4_result1_busy_q <= 1'b0;
    end else begin
      merge_q[1] <= t0_valid && result.tag_write && result.set == set_of(req_q.attr.line);
      merge_q[2] <= s1_q.valid && result.tag_write && result.set == set_of(s1_q.attr.line);
      merge_q[3] <= s2_q.valid && result.tag_write && result.set == set_of(s2_q.attr.line);
      merge_q[4] <= s3_q.valid && result.tag_write && result.set == set_of(s3_q.attr.line);
      t3_result1_busy_q <= result.valid && result.alloc && result.set == set_of(s2_q.attr.line);
      t3_result2_busy_q <= result2_set_next == set_of(s2_q.attr.line);
      t4_result1_busy_q <= result.valid && result.alloc && result.set == set_of(s3_q.attr.line);
    end
  end

endmodule
