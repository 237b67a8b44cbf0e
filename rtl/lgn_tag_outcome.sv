// Outcome of one tag pipeline operation at T4 and the tag row it leaves behind.
module lgn_tag_outcome
  import lgn_pkg::*;
#(
    parameter  int unsigned WAYS       = NUM_WAYS,
    parameter  int unsigned SET_W      = 11,
    localparam int unsigned WAY_BITS   = $clog2(WAYS),
    localparam int unsigned TAG_W      = LINE_ADDR_W - SET_W,
    localparam int unsigned TAG_DATA_W = TAG_W + 2 + PART_W
) (
    input logic clk_i,
    input logic rst_ni,

    // OPERATION AT T4
    input logic                      valid_i,
    input logic          [TRK_W-1:0] trk_i,
    input logic                      rsv_i,          // two response entries reserved
    input lgn_tp_op_e                op_i,
    // Two attribute fields are not read at T4
    // verilator lint_off UNUSEDSIGNAL
    input lgn_trk_attr_t             attr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [WAY_W-1:0] mt_way_i,
    input logic                      mt_by_part_i,
    input logic                      mt_drain_i,
    input logic                      drain_evict_i,  // decided at T3
    input logic                      drain_retry_i,

    // TAG ROW, MATCH AND HAZARDS
    input logic [ WAYS-1:0][TAG_DATA_W-1:0] base_entry_i,
    input logic [ WAYS-1:0]                 base_bad_i,
    input logic [ WAYS-1:0]                 busy_i,
    input logic [ WAYS-1:0]                 match_i,
    input logic                             hit_i,
    input logic                             stale_i,
    input logic                             merge_i,        // the row was written one cycle ago
    input logic                             chain_i,        // a chain to join, tail at link
    input logic [TRK_W-1:0]                 chain_link_i,
    input logic                             block_i,        // install rewrote the line's entry
    input logic                             set_end_i,      // busy ways may be stale
    input logic                             victim_i,
    input logic [TRK_W-1:0]                 victim_link_i,
    input logic [TRK_W-1:0]                 busy_trk_i,     // holder of the target way

    // REPLACEMENT
    input  logic                    repl_valid_i,
    input  lgn_tp_out_e             repl_res_i,
    input  logic        [WAY_W-1:0] repl_way_i,
    output logic                    repl_cancel_o,

    // OUTCOME
    output lgn_tp_out_e             outcome_o,
    output logic                    victim_wb_o,
    output logic        [TAG_W-1:0] victim_tag_o,

    // NEW TAG ROW
    output logic [ WAYS-1:0][TAG_DATA_W-1:0] next_entry_o,
    output logic [ WAYS-1:0]                 next_bad_o,
    output logic [ WAYS-1:0]                 changed_o,     // line or valid bit changed
    output logic                             row_change_o,  // only a dirty bit changed
    output logic                             repair_o,
    output logic [WAY_W-1:0]                 repair_way_o,

    // ERRORS FOUND BY THE LOOKUP
    input logic                     ce_i,
    input logic         [WAY_W-1:0] ce_way_i,
    input logic                     ue_i,
    input logic         [WAY_W-1:0] ue_way_i,
    input lgn_err_evt_t             repl_err_i,

    // SLICE OUTPUTS
    output logic                      tp_out_valid_o,
    output lgn_tp_out_t               tp_out_o,
    output logic                      tp_da_req_valid_o,
    output lgn_da_req_t               tp_da_req_o,
    output logic                      tp_rsp_rel_valid_o,
    output logic         [PORT_W-1:0] tp_rsp_rel_port_o,
    output logic         [       1:0] tp_rsp_rel_count_o,
    output lgn_err_evt_t              tp_err_o
);

  typedef struct packed {
    logic              valid;
    logic              dirty;
    logic [PART_W-1:0] owner;
    logic [TAG_W-1:0]  tag;
  } entry_t;

  entry_t [    WAYS-1:0] base;
  logic   [WAY_BITS-1:0] target_way;
  logic   [WAY_BITS-1:0] repl_index;

  assign base       = base_entry_i;
  assign target_way = WAY_BITS'(lowest_way(NUM_WAYS'(match_i)));
  assign repl_index = repl_way_i[WAY_BITS-1:0];

  // T4 OUTCOME
  lgn_tp_out_e             outcome;
  logic        [WAY_W-1:0] out_way;
  logic        [TRK_W-1:0] out_link;
  logic                    hit_busy;
  logic                    is_read;
  logic        [ WAYS-1:0] bad_free;
  logic        [ WAYS-1:0] bad_busy;
  logic        [ WAYS-1:0] own_way;
  entry_t                  target_entry;
  // The owner field of the victim entry is not needed
  // verilator lint_off UNUSEDSIGNAL
  entry_t                  victim_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                    mt_write_back;
  logic                    mt_owned;
  logic                    mt_retry;
  logic                    mt_busy;
  logic                    mt_skip;
  logic                    mt_act;
  logic        [ WAYS-1:0] scrub_ways;

  assign is_read = attr_i.kind == KIND_READ;
  assign hit_busy = busy_i[target_way];
  assign bad_free = base_bad_i & ~busy_i;
  assign own_way = (op_i inside {TP_OP_FILL_FAIL, TP_OP_INSTALL}) ? match_i : '0;
  assign bad_busy = base_bad_i & busy_i & ~own_way;
  assign target_entry = base[target_way];
  assign victim_entry = base[repl_index];

  // MAINTENANCE AT T4
  // A clean or invalidate step acts on a valid, readable, idle line of its scope. A busy way
  // is answered MT_BUSY with the tracker holding its allocation, so that the engine can
  // return once that allocation has ended. An unreadable busy way is also revisited after
  // its repair, because its line may belong to the scope. A drain step evicts only on the
  // registered decision of its T3, and is revisited when that decision could not be made.
  assign mt_owned = (!mt_by_part_i || target_entry.owner == attr_i.part)
                  && (!mt_drain_i || drain_evict_i);
  assign mt_retry = mt_drain_i && drain_retry_i && target_entry.owner == attr_i.part
                  && target_entry.valid && !base_bad_i[target_way];
  assign mt_busy = (hit_busy && (base_bad_i[target_way] || mt_owned)) || mt_retry;
  assign mt_skip = base_bad_i[target_way] || !target_entry.valid || !mt_owned;
  assign mt_act = op_i inside {TP_OP_MT_CLEAN, TP_OP_MT_INVAL} && hit_i && !stale_i
                && !mt_busy && !mt_skip;
  assign mt_write_back = mt_act && target_entry.dirty;

  // A scrub step takes the first valid, readable, idle way at or after its own way.
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      scrub_ways[way] = WAY_W'(way) >= mt_way_i && base[way].valid && !base_bad_i[way]
                      && !busy_i[way];
    end
  end

  always_comb begin
    outcome       = TP_OUT_MT_DONE;
    out_way       = WAY_W'(target_way);
    out_link      = '0;
    repl_cancel_o = 1'b0;
    unique case (op_i)
      TP_OP_REQ: begin
        repl_cancel_o = 1'b1;
        if (hit_i && stale_i) begin
          outcome  = TP_OUT_REPLAY;
          out_link = chain_link_i;
        end else if (chain_i) begin
          outcome  = TP_OUT_PARKED;
          out_link = chain_link_i;
        end else if (block_i) begin
          // An install that rewrote the line's entry holds no line entry to park behind, and
          // the row this lookup read may predate its row write
          outcome = TP_OUT_REPLAY;
        end else if (hit_i && hit_busy) begin
          // A busy way that ended after the busy-way query would give no wake
          outcome = set_end_i ? TP_OUT_REPLAY : TP_OUT_SET_WAIT;
        end else if (hit_i) begin
          outcome       = is_read ? TP_OUT_READ_HIT : TP_OUT_WRITE_HIT;
          repl_cancel_o = 1'b0;
        end else if (bad_busy != '0) begin
          // An unreadable busy way may hold this line, and its row write rebuilds one such
          // entry from the holder, so the lookup is made again rather than miss beside it
          outcome = TP_OUT_REPLAY;
        end else if (victim_i) begin
          outcome  = is_read ? TP_OUT_VIC_HIT : TP_OUT_VIC_WAIT;
          out_link = victim_link_i;
        end else if (merge_i) begin
          // The victim keys were built without the row written one cycle ago
          outcome = TP_OUT_REPLAY;
        end else if (repl_valid_i && set_end_i &&
                     (repl_res_i == TP_OUT_MISS || repl_res_i == TP_OUT_SET_WAIT)) begin
          // The victim choice or the set wait rests on busy ways that may have ended
          outcome = TP_OUT_REPLAY;
        end else if (repl_valid_i) begin
          outcome       = repl_res_i;
          out_way       = repl_way_i;
          repl_cancel_o = 1'b0;
        end else begin
          outcome = TP_OUT_REPLAY;
        end
      end
      TP_OP_FILL_FAIL: outcome = TP_OUT_FILL_FAIL;
      TP_OP_INSTALL: outcome = TP_OUT_INSTALL;
      TP_OP_SWEEP: outcome = TP_OUT_MT_DONE;
      TP_OP_MT_SCRUB: begin
        repl_cancel_o = 1'b1;
        outcome       = (scrub_ways != '0) ? TP_OUT_MT_DONE : TP_OUT_MT_BUSY;
        out_way       = lowest_way(NUM_WAYS'(scrub_ways));
      end
      default: begin
        repl_cancel_o = !mt_act;
        if (!hit_i) begin
          outcome = TP_OUT_MT_DONE;
        end else if (stale_i || mt_busy) begin
          outcome  = TP_OUT_MT_BUSY;
          out_link = busy_trk_i;
        end else if (mt_write_back) begin
          outcome = TP_OUT_MT_WB;
        end
      end
    endcase
  end

  assign outcome_o = outcome;
  assign victim_wb_o  = (outcome == TP_OUT_MISS && victim_entry.valid && victim_entry.dirty)
                      || outcome == TP_OUT_MT_WB;
  // The victim line is given for every lookup, so the write-back searches at T4 need not
  // wait for the outcome.
  assign victim_tag_o = (op_i == TP_OP_REQ) ? victim_entry.tag : target_entry.tag;

  // NEW TAG ROW
  // An install writes its way only when the entry read differs from the allocation, so
  // a clean install costs no row write.
  entry_t [WAYS-1:0] next_entry;
  entry_t            install_entry;
  logic              install_write;

  always_comb begin
    install_entry       = '0;
    install_entry.valid = 1'b1;
    install_entry.dirty = !is_read;
    install_entry.owner = attr_i.part;
    install_entry.tag   = attr_i.line[LINE_ADDR_W-1:SET_W];
  end

  assign install_write = op_i == TP_OP_INSTALL && hit_i
                       && (base_bad_i[target_way] || target_entry != install_entry);

  always_comb begin
    next_entry   = base;
    next_bad_o   = base_bad_i;
    changed_o    = '0;
    row_change_o = 1'b0;
    repair_o     = 1'b0;
    repair_way_o = '0;

    // Unreadable entries of idle ways become invalid
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (bad_free[way]) begin
        next_entry[way] = '0;
        next_bad_o[way] = 1'b0;
        changed_o[way]  = 1'b1;
      end
    end

    if (op_i == TP_OP_FILL_FAIL && hit_i) begin
      next_entry[target_way] = '0;
      next_bad_o[target_way] = 1'b0;
      changed_o[target_way]  = 1'b1;
    end

    if (install_write) begin
      next_entry[target_way] = install_entry;
      next_bad_o[target_way] = 1'b0;
      changed_o[target_way]  = 1'b1;
    end

    // One busy unreadable entry per row write is rebuilt from its holder
    if (bad_busy != '0) begin
      repair_o     = 1'b1;
      repair_way_o = lowest_way(NUM_WAYS'(bad_busy));
    end

    unique case (outcome)
      TP_OUT_WRITE_HIT: begin
        if (!base[target_way].dirty) begin
          next_entry[target_way].dirty = 1'b1;
          row_change_o                 = 1'b1;
        end
      end
      TP_OUT_MISS: begin
        next_entry[repl_index].valid = 1'b1;
        next_entry[repl_index].dirty = !is_read;
        next_entry[repl_index].owner = attr_i.part;
        next_entry[repl_index].tag   = attr_i.line[LINE_ADDR_W-1:SET_W];
        changed_o[repl_index]        = 1'b1;
      end
      TP_OUT_MT_WB, TP_OUT_MT_DONE: begin
        if (op_i == TP_OP_MT_INVAL && mt_act) begin
          next_entry[target_way] = '0;
          changed_o[target_way]  = 1'b1;
        end else if (op_i == TP_OP_MT_CLEAN && outcome == TP_OUT_MT_WB) begin
          next_entry[target_way].dirty = 1'b0;
          row_change_o                 = 1'b1;
        end
      end
      default: ;
    endcase

    if (op_i == TP_OP_SWEEP) begin
      next_entry = '0;
      next_bad_o = '0;
      changed_o  = '1;
      repair_o   = 1'b0;
    end
  end

  assign next_entry_o = next_entry;

  // SLICE OUTPUTS
  logic [SET_W-1:0] set;
  logic             need_fill;

  assign set       = attr_i.line[SET_W-1:0];
  assign need_fill = !(attr_i.full && !is_read);

  always_comb begin
    tp_out_valid_o = valid_i;
    tp_out_o = '0;
    tp_out_o.kind = outcome;
    tp_out_o.trk = trk_i;
    tp_out_o.line = attr_i.line;
    tp_out_o.way = out_way;
    tp_out_o.link = out_link;
    tp_out_o.need_fill = outcome == TP_OUT_MISS && need_fill;
    tp_out_o.victim_wb = victim_wb_o;
    tp_out_o.victim_line = {victim_tag_o, set};
    tp_out_o.joins        = op_i == TP_OP_REQ && chain_i &&
        (outcome == TP_OUT_PARKED || outcome == TP_OUT_REPLAY);
    if (op_i inside {TP_OP_MT_CLEAN, TP_OP_MT_INVAL, TP_OP_MT_SCRUB} && hit_i) begin
      tp_out_o.line = {base[out_way[WAY_BITS-1:0]].tag, set};
    end
  end

  // The data array reads only the set of the line, so a victim read carries the lookup's
  // own line, which has the same set. The request fields other than valid are chosen from
  // registered inputs, which keeps the late row merge and the outcome off them. They are
  // read only with valid.
  logic own_hit;

  assign own_hit = op_i == TP_OP_REQ && hit_i;

  always_comb begin
    tp_da_req_valid_o = 1'b0;
    tp_da_req_o       = '0;
    tp_da_req_o.trk   = trk_i;
    tp_da_req_o.port  = attr_i.port;
    tp_da_req_o.rid   = attr_i.rid;
    tp_da_req_o.line  = attr_i.line;
    tp_da_req_o.way   = (op_i == TP_OP_REQ && !hit_i) ? repl_way_i : WAY_W'(target_way);
    tp_da_req_o.beats = own_hit ? attr_i.beats : '1;
    tp_da_req_o.op    = own_hit ? (is_read ? DA_RD_HIT : DA_WR_HIT) : DA_RD_VICTIM;
    unique case (outcome)
      TP_OUT_READ_HIT, TP_OUT_WRITE_HIT: tp_da_req_valid_o = valid_i;
      TP_OUT_MISS, TP_OUT_MT_WB: tp_da_req_valid_o = valid_i && victim_wb_o;
      default: ;
    endcase
  end

  // RESPONSE SPACE RELEASE
  // Entries a read does not use are returned one cycle after T4, so that the outcome does
  // not reach the reservation flags of the slice response in the same cycle.
  logic [1:0] keep;
  logic       release_valid;

  assign keep = (outcome == TP_OUT_READ_HIT) ? 2'(attr_i.beats[0]) + 2'(attr_i.beats[1]) : 2'd0;
  assign release_valid = valid_i && rsv_i && keep != 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_rsp_rel_valid_o <= 1'b0;
      tp_rsp_rel_port_o  <= '0;
      tp_rsp_rel_count_o <= '0;
    end else begin
      tp_rsp_rel_valid_o <= release_valid;
      if (release_valid) begin
        tp_rsp_rel_port_o  <= attr_i.port;
        tp_rsp_rel_count_o <= 2'd2 - keep;
      end
    end
  end

  // ERROR EVENTS
  // One event per cycle. An uncorrectable entry outranks a replacement parity error,
  // which outranks a corrected entry.
  lgn_err_evt_t err;
  logic         t4_err_valid;

  assign t4_err_valid = valid_i && !merge_i && op_i != TP_OP_SWEEP;

  always_comb begin
    err = '0;
    if (t4_err_valid && ue_i) begin
      err.valid = 1'b1;
      err.code = ERR_TAG_UE;
      err.info[WAY_W-1:0] = ue_way_i;
      err.info[8+:SET_W] = set;
    end else if (repl_err_i.valid) begin
      err = repl_err_i;
    end else if (t4_err_valid && ce_i) begin
      err.valid = 1'b1;
      err.code = ERR_TAG_CE;
      err.info[WAY_W-1:0] = ce_way_i;
      err.info[8+:SET_W] = set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_err_o <= '0;
    end else if (err.valid || tp_err_o.valid) begin
      tp_err_o <= err;
    end
  end

endmodule
