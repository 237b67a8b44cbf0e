// Trackers of one slice: request state, address CAM, wake-up and memory scheduling.
module lgn_tracker
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned SET_BITS = $clog2(SETS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

    // INGRESS
    output logic          [TRACKERS-1:0] trk_ing_free_o,
    output logic          [     TRK_W:0] trk_ing_busy_read_o,
    output logic          [     TRK_W:0] trk_ing_busy_write_o,
    output logic          [     TRK_W:0] trk_ing_busy_maint_o,
    input  logic                         ing_trk_alloc_valid_i,
    input  logic          [   TRK_W-1:0] ing_trk_alloc_trk_i,
    input  lgn_trk_attr_t                ing_trk_alloc_attr_i,

    // TAG PIPELINE
    output logic                                       trk_tp_wake_valid_o,
    output logic          [      TRK_W-1:0]            trk_tp_wake_trk_o,
    output lgn_tp_op_e                                 trk_tp_wake_op_o,
    output lgn_trk_attr_t                              trk_tp_wake_attr_o,
    input  logic                                       tp_trk_wake_pop_i,
    input  logic          [      TRK_W-1:0]            tp_trk_attr_trk_i,
    output lgn_trk_attr_t                              trk_tp_attr_o,
    input  logic          [      TRK_W-1:0]            tp_trk_repair_trk_i,
    output lgn_trk_attr_t                              trk_tp_repair_attr_o,
    input  logic                                       tp_trk_cam_valid_i,
    input  logic          [LINE_ADDR_W-1:0]            tp_trk_cam_line_i,
    input  logic          [      TRK_W-1:0]            tp_trk_cam_trk_i,
    output lgn_cam_rsp_t                               trk_tp_cam_o,
    input  logic          [LINE_ADDR_W-1:0]            tp_trk_busy_line_i,
    output logic          [   NUM_WAYS-1:0]            trk_tp_busy_ways_o,
    output logic          [   NUM_WAYS-1:0][TRK_W-1:0] trk_tp_busy_trk_o,
    input  logic                                       tp_out_valid_i,
    input  lgn_tp_out_t                                tp_out_i,
    input  logic          [LINE_ADDR_W-1:0]            tp_trk_look_line_t4_i,  // lookup's line
    input  logic          [      TRK_W-1:0]            tp_trk_vic_link_t4_i,   // victim holder

    // AXI MASTER
    output logic          trk_axi_rd_valid_o,
    input  logic          axi_trk_rd_ready_i,
    output lgn_mem_rd_t   trk_axi_rd_o,
    output logic          trk_axi_wr_valid_o,
    input  logic          axi_trk_wr_ready_i,
    output lgn_mem_wr_t   trk_axi_wr_o,
    input  logic          axi_trk_bdone_valid_i,
    input  lgn_mem_done_t axi_trk_bdone_i,

    // LINE BUFFER
    input  logic                          lbuf_trk_fill_done_valid_i,
    input  lgn_mem_done_t                 lbuf_trk_fill_done_i,
    input  logic                          lbuf_trk_vic_done_valid_i,
    input  logic              [TRK_W-1:0] lbuf_trk_vic_done_trk_i,
    output logic                          trk_lbuf_rsp_valid_o,
    input  logic                          lbuf_trk_rsp_ready_i,
    output lgn_lbuf_rsp_req_t             trk_lbuf_rsp_o,
    input  logic                          lbuf_trk_rsp_done_valid_i,
    input  logic              [TRK_W-1:0] lbuf_trk_rsp_done_trk_i,

    // DATA ARRAY
    output logic         [ PARITIES-1:0] trk_da_req_valid_o,
    input  logic         [ PARITIES-1:0] da_trk_req_ready_i,
    output lgn_da_req_t  [ PARITIES-1:0] trk_da_req_o,
    output logic                         trk_tp_withhold_o,
    input  logic         [NUM_BANKS-1:0] da_trk_done_valid_i,
    input  lgn_da_done_t [NUM_BANKS-1:0] da_trk_done_i,

    // SLICE RESPONSE
    output logic           trk_rsp_valid_o,
    input  logic           rsp_trk_ready_i,
    output lgn_slice_rsp_t trk_rsp_o,

    // MAINTENANCE AND ERRORS
    output logic                        trk_mt_out_valid_o,
    output lgn_tp_out_t                 trk_mt_out_o,
    output logic         [TRACKERS-1:0] trk_mt_wr_pending_o,
    output logic         [TRACKERS-1:0] trk_mt_alloc_busy_o,
    output lgn_err_evt_t                trk_err_o
);

  // SIZE LIMITS
  if (size_problem(SETS, NUM_WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(SETS, NUM_WAYS, TRACKERS));
  end

  localparam int unsigned NUM_ENDS = 1;  // installs and failed fills, both at their outcome
  localparam int unsigned COUNT_W = TRK_W + 1;
  localparam int unsigned IDX_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned NUM_OUT_KINDS = 1 << $bits(lgn_tp_out_e);
  localparam int unsigned GROUP_BITS = 4;  // 16 entries per copy of the broadcast flops
  localparam int unsigned NUM_GROUPS = (TRACKERS + (1 << GROUP_BITS) - 1) >> GROUP_BITS;

  // Outcome register at the tracker boundary
  typedef struct packed {
    logic                     valid;
    lgn_tp_out_t              out;
    logic [NUM_OUT_KINDS-1:0] kind;
  } out_stage_t;

  // Outcome fields that the entries read, with the searches made for them at T4, copied
  // per group of trackers
  typedef struct packed {
    logic [NUM_OUT_KINDS-1:0] kind;
    logic [WAY_W-1:0]         way;
    logic                     need_fill;
    logic                     victim_wb;
    logic [LINE_ADDR_W-1:0]   victim_line;
    logic [TRK_W-1:0]         link;
    logic                     joins;
    logic                     link_vic_ok;
    logic                     mo_hit;
    logic [TRK_W-1:0]         mo_trk;
    logic                     vic_order_hit;
    logic [TRK_W-1:0]         vic_order_trk;
  } group_out_t;

  // EVENTS PER TRACKER
  logic          [     TRACKERS-1:0]                  alloc_vec;
  logic          [     TRACKERS-1:0]                  fill_vec;
  logic          [     TRACKERS-1:0]                  vic_done_vec;
  logic          [     TRACKERS-1:0]                  bdone_vec_d;
  logic          [     TRACKERS-1:0]                  bdone_vec_q;
  logic                                               bdone_err_q;
  logic          [     TRACKERS-1:0]                  rsp_done_vec;
  logic          [     TRACKERS-1:0]                  reader_dec_vec;

  // TRACKER STATE
  logic          [     TRACKERS-1:0]                  free;
  logic          [     TRACKERS-1:0]                  busy_stay;
  lgn_trk_attr_t [     TRACKERS-1:0]                  attr;
  logic          [     TRACKERS-1:0][LINE_ADDR_W-1:0] line;
  logic          [     TRACKERS-1:0][      WAY_W-1:0] way;
  logic          [     TRACKERS-1:0][      TRK_W-1:0] link;
  logic          [     TRACKERS-1:0]                  alloc_busy;
  logic          [     TRACKERS-1:0]                  alloc_end;
  // The allocation ends at the install outcome, so the bank that wrote the fill is not used
  // verilator lint_off UNUSEDSIGNAL
  logic          [     TRACKERS-1:0][  NUM_BANKS-1:0] end_bank;
  // verilator lint_on UNUSEDSIGNAL
  logic          [     TRACKERS-1:0]                  lentry;
  logic          [     TRACKERS-1:0]                  tail;
  logic          [     TRACKERS-1:0]                  vic_valid;
  logic          [     TRACKERS-1:0]                  vic_cap;
  logic          [     TRACKERS-1:0]                  vic_end;
  logic          [     TRACKERS-1:0][LINE_ADDR_W-1:0] vic_line;
  logic          [     TRACKERS-1:0]                  wr_pending;
  logic          [     TRACKERS-1:0]                  rd_out;
  logic          [     TRACKERS-1:0]                  aw_out;
  logic          [     TRACKERS-1:0]                  wake_rdy;
  logic          [     TRACKERS-1:0]                  wake_fail;
  logic          [     TRACKERS-1:0]                  da_rdy;
  logic          [     TRACKERS-1:0]                  rsp_rdy;
  logic          [     TRACKERS-1:0]                  rsp_err;
  logic          [     TRACKERS-1:0]                  lb_rdy;
  logic          [     TRACKERS-1:0]                  lb_vic;
  logic          [     TRACKERS-1:0]                  ar_rdy;
  logic          [     TRACKERS-1:0]                  aw_rdy;
  logic          [     TRACKERS-1:0]                  aw_vic;

  // OUTCOME AT T4
  logic                                               link_vic_ok;
  logic                                               order_hit;
  logic          [        TRK_W-1:0]                  order_trk;
  logic                                               vic_order_hit;
  logic          [        TRK_W-1:0]                  vic_order_trk;
  logic          [     TRACKERS-1:0]                  vic_wait;
  out_stage_t                                         out_d;
  logic          [     TRACKERS-1:0]                  out_sel_d;
  logic          [     TRACKERS-1:0]                  lose_tail_d;
  logic          [     TRACKERS-1:0]                  reader_inc_d;
  logic          [     TRACKERS-1:0]                  vic_link_sel;

  // OUTCOME AT T5
  out_stage_t                                         out_q;
  logic          [     TRACKERS-1:0]                  out_sel_q;
  logic          [     TRACKERS-1:0]                  lose_tail_q;
  logic          [     TRACKERS-1:0]                  reader_inc_q;
  // The entries read their group's kind bits, and every bit here is read by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic          [NUM_OUT_KINDS-1:0]                  out_kind;
  // verilator lint_on UNUSEDSIGNAL
  group_out_t                                         group_out_d;
  group_out_t    [   NUM_GROUPS-1:0]                  group_out_q;
  logic          [   NUM_GROUPS-1:0]                  group_bdone_err_q;

  // DATA ARRAY BEATS
  logic          [    NUM_BANKS-1:0][   TRACKERS-1:0] da_done_vec;
  logic          [    NUM_BANKS-1:0]                  da_done_hit;
  logic          [    NUM_BANKS-1:0]                  da_done_fill;
  logic          [     TRACKERS-1:0][  NUM_BEATS-1:0] hit_beats;
  logic          [     TRACKERS-1:0][  NUM_BEATS-1:0] fill_beats;
  logic          [     TRACKERS-1:0][  NUM_BANKS-1:0] fill_banks;

  // ENDS OF ALLOCATIONS
  logic          [     NUM_ENDS-1:0]                  end_valid_d;
  logic          [     NUM_ENDS-1:0][   SET_BITS-1:0] end_set_d;
  logic          [   NUM_GROUPS-1:0]                  group_busy;
  logic          [   NUM_GROUPS-1:0][     NUM_ENDS-1:0] group_end_valid_q;
  logic          [   NUM_GROUPS-1:0][     NUM_ENDS-1:0][SET_BITS-1:0] group_end_set_q;

  // ISSUE CHANNELS
  logic          [     TRACKERS-1:0]                  wake_load;
  logic          [     TRACKERS-1:0]                  wake_fire;
  logic          [     TRACKERS-1:0]                  da_load;
  logic          [     TRACKERS-1:0]                  da_fire;
  logic          [     TRACKERS-1:0]                  rsp_load;
  logic          [     TRACKERS-1:0]                  rsp_fire;
  logic          [     TRACKERS-1:0]                  lb_load;
  logic          [     TRACKERS-1:0]                  lb_fire;
  logic          [     TRACKERS-1:0]                  ar_load;
  logic          [     TRACKERS-1:0]                  ar_fire;
  logic          [     TRACKERS-1:0]                  aw_load;
  logic          [     TRACKERS-1:0]                  aw_fire;

  // COUNTS
  // verilator lint_off UNUSEDSIGNAL
  logic          [      COUNT_W-1:0]                  rd_count;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic                                               rd_done;
  logic          [     TRACKERS-1:0]                  busy_read_vec;
  logic          [     TRACKERS-1:0]                  busy_write_vec;
  logic          [     TRACKERS-1:0]                  busy_maint_vec;
  logic          [      COUNT_W-1:0]                  busy_read_base;
  logic          [      COUNT_W-1:0]                  busy_write_base;
  logic          [      COUNT_W-1:0]                  busy_maint_base;
  logic          [      COUNT_W-1:0]                  busy_read_inc;
  logic          [      COUNT_W-1:0]                  busy_write_inc;
  logic          [      COUNT_W-1:0]                  busy_maint_inc;
  logic                                               alloc_read;
  logic                                               alloc_write;
  logic                                               alloc_maint;
  logic          [      COUNT_W-1:0]                  busy_read_d;
  logic          [      COUNT_W-1:0]                  busy_write_d;
  logic          [      COUNT_W-1:0]                  busy_maint_d;
  logic          [      COUNT_W-1:0]                  busy_read_q;
  logic          [      COUNT_W-1:0]                  busy_write_q;
  logic          [      COUNT_W-1:0]                  busy_maint_q;

  // INSTALLS
  logic          [     TRACKERS-1:0]                  install_pend_q;  // fill written, install due
  logic          [     TRACKERS-1:0]                  install_sent_q;
  logic          [     TRACKERS-1:0]                  install_rdy;
  logic          [     TRACKERS-1:0]                  install_out_vec;
  logic                                               install_cand_valid;
  logic          [        TRK_W-1:0]                  install_cand_trk;
  logic          [        IDX_W-1:0]                  install_cand_idx;
  logic                                               install_load;
  // The slot index and handover are enough, the one-hot grant and fire are not read
  // verilator lint_off UNUSEDSIGNAL
  logic          [     TRACKERS-1:0]                  install_gnt;
  logic                                               install_fire;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               install_valid;
  logic          [        TRK_W-1:0]                  install_trk;
  logic                                               install_pop;
  logic                                               install_sel;
  logic                                               keep_install_q;
  logic                                               keep_wake_q;
  logic          [     TRACKERS-1:0]                  way_busy;
  logic                                               wake_valid;
  logic          [        TRK_W-1:0]                  wake_trk;
  lgn_tp_op_e                                         wake_op;
  logic                                               wake_pop;

  // ERROR EVENTS
  logic          [     TRACKERS-1:0]                  err_hold;
  logic          [     TRACKERS-1:0]                  free_hold;

  // Adder tree, so the count does not become a chain of 64 increments. It always has 64
  // inputs, and those at TRACKERS and above are tied to zero.
  function automatic logic [COUNT_W-1:0] popcount(input logic [NUM_TRK-1:0] vec);
    logic [ NUM_TRK/2-1:0][1:0] level1;
    logic [ NUM_TRK/4-1:0][2:0] level2;
    logic [ NUM_TRK/8-1:0][3:0] level3;
    logic [NUM_TRK/16-1:0][4:0] level4;
    logic [NUM_TRK/32-1:0][5:0] level5;
    for (int i = 0; i < NUM_TRK / 2; i++) level1[i] = {1'b0, vec[2*i]} + {1'b0, vec[2*i+1]};
    for (int i = 0; i < NUM_TRK / 4; i++) level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    for (int i = 0; i < NUM_TRK / 8; i++) level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    for (int i = 0; i < NUM_TRK / 16; i++) level4[i] = {1'b0, level3[2*i]} + {1'b0, level3[2*i+1]};
    for (int i = 0; i < NUM_TRK / 32; i++) level5[i] = {1'b0, level4[2*i]} + {1'b0, level4[2*i+1]};
    return {1'b0, level5[0]} + {1'b0, level5[1]};
  endfunction

  // EVENT DECODE
  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      alloc_vec[trk] = ing_trk_alloc_valid_i && (ing_trk_alloc_trk_i == TRK_W'(trk));
      fill_vec[trk] = lbuf_trk_fill_done_valid_i && (lbuf_trk_fill_done_i.trk == TRK_W'(trk));
      vic_done_vec[trk] = lbuf_trk_vic_done_valid_i && (lbuf_trk_vic_done_trk_i == TRK_W'(trk));
      bdone_vec_d[trk] = axi_trk_bdone_valid_i && (axi_trk_bdone_i.trk == TRK_W'(trk));
      rsp_done_vec[trk] = lbuf_trk_rsp_done_valid_i && (lbuf_trk_rsp_done_trk_i == TRK_W'(trk));
      reader_dec_vec[trk] = lbuf_trk_rsp_done_valid_i &&
          trk_bit(NUM_TRK'(lb_vic), lbuf_trk_rsp_done_trk_i) &&
          (link[lbuf_trk_rsp_done_trk_i] == TRK_W'(trk));
    end
  end

  // B COMPLETIONS
  // The completion is registered as a one-hot vector, so the entries are driven from
  // flops. The write-back stays valid for that cycle, which only holds back readers and
  // waiters of its line for one more cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_vec_q <= '0;
    end else if (axi_trk_bdone_valid_i || (bdone_vec_q != '0)) begin
      bdone_vec_q <= bdone_vec_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_err_q <= 1'b0;
    end else if (axi_trk_bdone_valid_i) begin
      bdone_err_q <= axi_trk_bdone_i.err;
    end
  end

  // Entries read the error bit from their group's copy, which loads only for a B of the
  // group, so the copies cannot be merged into one flop.
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_bdone_err
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_bdone_err_q[group] <= 1'b0;
      end else if (axi_trk_bdone_valid_i &&
                   (32'(axi_trk_bdone_i.trk) >> GROUP_BITS) == group) begin
        group_bdone_err_q[group] <= axi_trk_bdone_i.err;
      end
    end
  end

  // OUTCOME AT T4
  // Everything that the entries need from the outcome is decoded here and registered,
  // so an entry's next state reads flops only: the outcome's one-hot select, the old
  // tail's and the victim holder's selects, the kind bits and the search results. The
  // tag pipeline has already decided the join and named the link.
  // The holder check and the own-line order search compare the lookup's line and victim
  // holder, which the tag pipeline gives straight from its T4 registers. The outcome's line
  // and link are the same for every outcome that reads those results, but they arrive late.
  always_comb begin
    out_d       = '0;
    out_d.valid = tp_out_valid_i;
    out_d.out   = tp_out_i;
    out_d.kind  = tp_out_valid_i ? (NUM_OUT_KINDS'(1) << tp_out_i.kind) : '0;
  end

  assign out_sel_d = tp_out_valid_i ? (TRACKERS'(1) << tp_out_i.trk) : '0;
  assign lose_tail_d = (tp_out_valid_i && tp_out_i.joins) ? (TRACKERS'(1) << tp_out_i.link) : '0;
  assign vic_link_sel = TRACKERS'(1) << tp_trk_vic_link_t4_i;
  assign reader_inc_d = (tp_out_valid_i && (tp_out_i.kind == TP_OUT_VIC_HIT) && link_vic_ok) ?
      vic_link_sel : '0;

  // OUTCOME REGISTER (T5)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q        <= '0;
      out_sel_q    <= '0;
      lose_tail_q  <= '0;
      reader_inc_q <= '0;
    end else if (tp_out_valid_i || out_q.valid) begin
      out_q        <= out_d;
      out_sel_q    <= out_sel_d;
      lose_tail_q  <= lose_tail_d;
      reader_inc_q <= reader_inc_d;
    end
  end

  assign out_kind = out_q.kind;

  // GROUP COPIES OF THE OUTCOME
  // Each copy drives the 16 entries of its group and loads only for an outcome of one of
  // them. A copy keeps an older outcome otherwise, and its entries read it only under
  // their own select.
  always_comb begin
    group_out_d               = '0;
    group_out_d.kind          = NUM_OUT_KINDS'(1) << tp_out_i.kind;
    group_out_d.way           = tp_out_i.way;
    group_out_d.need_fill     = tp_out_i.need_fill;
    group_out_d.victim_wb     = tp_out_i.victim_wb;
    group_out_d.victim_line   = tp_out_i.victim_line;
    group_out_d.link          = tp_out_i.link;
    group_out_d.joins         = tp_out_i.joins;
    group_out_d.link_vic_ok   = link_vic_ok;
    group_out_d.mo_hit        = order_hit;
    group_out_d.mo_trk        = order_trk;
    group_out_d.vic_order_hit = vic_order_hit;
    group_out_d.vic_order_trk = vic_order_trk;
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group_out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_out_q[group] <= '0;
      end else if (tp_out_valid_i && (32'(tp_out_i.trk) >> GROUP_BITS) == group) begin
        group_out_q[group] <= group_out_d;
      end
    end
  end

  // DATA ARRAY BEATS
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      da_done_vec[bank] = da_trk_done_valid_i[bank] ? (TRACKERS'(1) << da_trk_done_i[bank].trk) :
          '0;
      da_done_hit[bank] = (da_trk_done_i[bank].op == DA_RD_HIT) ||
          (da_trk_done_i[bank].op == DA_WR_HIT);
      da_done_fill[bank] = da_trk_done_i[bank].op == DA_WR_FILL;
    end
    for (int trk = 0; trk < TRACKERS; trk++) begin
      hit_beats[trk]  = '0;
      fill_beats[trk] = '0;
      fill_banks[trk] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (da_done_vec[bank][trk] && da_done_hit[bank]) begin
          hit_beats[trk][da_trk_done_i[bank].beat] = 1'b1;
        end
        if (da_done_vec[bank][trk] && da_done_fill[bank]) begin
          fill_beats[trk][da_trk_done_i[bank].beat] = 1'b1;
          fill_banks[trk][bank] = 1'b1;
        end
      end
    end
  end

  // TRACKERS
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : g_trk
    lgn_tracker_entry #(
        .SETS    (SETS),
        .TRACKERS(TRACKERS),
        .NUM_ENDS(NUM_ENDS)
    ) u_entry (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .alloc_i            (alloc_vec[trk]),
        .alloc_attr_i       (ing_trk_alloc_attr_i),
        .out_valid_i        (out_sel_q[trk]),
        .out_kind_i         (group_out_q[trk>>GROUP_BITS].kind),
        .out_way_i          (group_out_q[trk>>GROUP_BITS].way),
        .out_need_fill_i    (group_out_q[trk>>GROUP_BITS].need_fill),
        .out_victim_wb_i    (group_out_q[trk>>GROUP_BITS].victim_wb),
        .out_victim_line_i  (group_out_q[trk>>GROUP_BITS].victim_line),
        .out_link_i         (group_out_q[trk>>GROUP_BITS].link),
        .out_join_i         (group_out_q[trk>>GROUP_BITS].joins),
        .out_link_vic_ok_i  (group_out_q[trk>>GROUP_BITS].link_vic_ok),
        .out_mo_hit_i       (group_out_q[trk>>GROUP_BITS].mo_hit),
        .out_mo_trk_i       (group_out_q[trk>>GROUP_BITS].mo_trk),
        .out_vic_order_hit_i(group_out_q[trk>>GROUP_BITS].vic_order_hit),
        .out_vic_order_trk_i(group_out_q[trk>>GROUP_BITS].vic_order_trk),
        .lose_tail_i        (lose_tail_q[trk]),
        .reader_inc_i       (reader_inc_q[trk]),
        .reader_dec_i       (reader_dec_vec[trk]),
        .fill_done_i        (fill_vec[trk]),
        .fill_err_i         (lbuf_trk_fill_done_i.err),
        .vic_done_i         (vic_done_vec[trk]),
        .bdone_i            (bdone_vec_q[trk]),
        .bdone_err_i        (group_bdone_err_q[trk>>GROUP_BITS]),
        .rsp_done_i         (rsp_done_vec[trk]),
        .hit_beats_i        (hit_beats[trk]),
        .fill_beats_i       (fill_beats[trk]),
        .fill_banks_i       (fill_banks[trk]),
        .end_valid_i        (group_end_valid_q[trk>>GROUP_BITS]),
        .end_set_i          (group_end_set_q[trk>>GROUP_BITS]),
        .lentry_i           (lentry),
        .vic_valid_i        (vic_valid),
        .vic_cap_i          (vic_cap),
        .wake_load_i        (wake_load[trk]),
        .wake_fire_i        (wake_fire[trk]),
        .da_load_i          (da_load[trk]),
        .da_fire_i          (da_fire[trk]),
        .rsp_load_i         (rsp_load[trk]),
        .rsp_fire_i         (rsp_fire[trk]),
        .lb_load_i          (lb_load[trk]),
        .lb_fire_i          (lb_fire[trk]),
        .ar_load_i          (ar_load[trk]),
        .ar_fire_i          (ar_fire[trk]),
        .aw_load_i          (aw_load[trk]),
        .aw_fire_i          (aw_fire[trk]),
        .err_hold_i         (free_hold[trk]),
        .free_o             (free[trk]),
        .busy_stay_o        (busy_stay[trk]),
        .attr_o             (attr[trk]),
        .way_o              (way[trk]),
        .link_o             (link[trk]),
        .alloc_busy_o       (alloc_busy[trk]),
        .alloc_end_o        (alloc_end[trk]),
        .end_bank_o         (end_bank[trk]),
        .lentry_o           (lentry[trk]),
        .tail_o             (tail[trk]),
        .vic_valid_o        (vic_valid[trk]),
        .vic_cap_o          (vic_cap[trk]),
        .vic_end_o          (vic_end[trk]),
        .vic_line_o         (vic_line[trk]),
        .vic_wait_o         (vic_wait[trk]),
        .wr_pending_o       (wr_pending[trk]),
        .rd_out_o           (rd_out[trk]),
        .aw_out_o           (aw_out[trk]),
        .wake_rdy_o         (wake_rdy[trk]),
        .wake_fail_o        (wake_fail[trk]),
        .da_rdy_o           (da_rdy[trk]),
        .rsp_rdy_o          (rsp_rdy[trk]),
        .rsp_err_o          (rsp_err[trk]),
        .lb_rdy_o           (lb_rdy[trk]),
        .lb_vic_o           (lb_vic[trk]),
        .ar_rdy_o           (ar_rdy[trk]),
        .aw_rdy_o           (aw_rdy[trk]),
        .aw_vic_o           (aw_vic[trk])
    );

    assign line[trk] = attr[trk].line;
  end

  // ADDRESS CAM AND BUSY WAYS
  lgn_tracker_cam #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_cam (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lentry_i         (lentry),
      .tail_i           (tail),
      .line_i           (line),
      .vic_valid_i      (vic_valid),
      .vic_cap_i        (vic_cap),
      .vic_end_i        (vic_end),
      .vic_line_i       (vic_line),
      .alloc_busy_i     (way_busy),
      .way_i            (way),
      .lookup_valid_i   (tp_trk_cam_valid_i),
      .lookup_line_i    (tp_trk_cam_line_i),
      .lookup_trk_i     (tp_trk_cam_trk_i),
      .lookup_rsp_o     (trk_tp_cam_o),
      .busy_line_i      (tp_trk_busy_line_i),
      .busy_ways_o      (trk_tp_busy_ways_o),
      .busy_trk_o       (trk_tp_busy_trk_o),
      .out_line_i        (tp_trk_look_line_t4_i),
      .out_victim_line_i (tp_out_i.victim_line),
      .out_trk_i         (tp_out_i.trk),
      .out_link_i        (tp_trk_vic_link_t4_i),
      .pend_victim_i     (out_q.valid && out_q.out.victim_wb),
      .pend_victim_line_i(out_q.out.victim_line),
      .pend_trk_i        (out_q.out.trk),
      .link_vic_ok_o     (link_vic_ok),
      .order_hit_o       (order_hit),
      .order_trk_o       (order_trk),
      .vic_order_hit_o  (vic_order_hit),
      .vic_order_trk_o  (vic_order_trk),
      .vic_wait_i       (vic_wait)
  );

  // ENDS OF ALLOCATIONS
  // Registered once more, so every set waiter compares its set against flops.
  always_comb begin
    end_valid_d[0] = (out_kind[TP_OUT_FILL_FAIL] && ((out_sel_q & alloc_busy & wake_fail) != '0)) ||
        (out_kind[TP_OUT_INSTALL] && ((out_sel_q & install_pend_q) != '0));
    end_set_d[0] = out_q.out.line[SET_BITS-1:0];
  end

  // INSTALLS
  // A written fill is rewritten into its tag entry by an install op, and the way stays busy
  // and the tracker held until its outcome. A double-bit error that hit the entry after the
  // miss is repaired there even when no lookup of the set came in between.
  assign install_out_vec = out_kind[TP_OUT_INSTALL] ? out_sel_q : '0;
  assign install_rdy = install_pend_q & ~install_sent_q;
  assign way_busy = alloc_busy | install_pend_q;
  assign free_hold = err_hold | install_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_pend_q <= '0;
    end else if ((alloc_end != '0) || (install_out_vec != '0)) begin
      install_pend_q <= (install_pend_q | alloc_end) & ~install_out_vec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_sent_q <= '0;
    end else if (install_load || (install_out_vec != '0)) begin
      install_sent_q <= (install_sent_q | (install_load ? (TRACKERS'(1) << install_cand_trk) : '0))
          & ~install_out_vec;
    end
  end

  lgn_rr_arb #(
      .NUM(TRACKERS)
  ) u_install_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (install_rdy),
      .advance_i  (install_load),
      .gnt_o      (install_gnt),
      .gnt_idx_o  (install_cand_idx),
      .gnt_valid_o(install_cand_valid)
  );

  assign install_cand_trk = TRK_W'(install_cand_idx);

  lgn_tracker_slot u_install_slot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(install_cand_valid),
      .cand_trk_i  (install_cand_trk),
      .allow_i     (1'b1),
      .out_valid_o (install_valid),
      .out_ready_i (install_pop),
      .out_trk_o   (install_trk),
      .load_o      (install_load),
      .fire_o      (install_fire)
  );

  // WAKE PORT
  // Installs and wake-ups share the tag pipeline's wake port. An install goes first, and a
  // request shown but not yet taken stays on the port until it is popped.
  assign install_sel = keep_install_q || (!keep_wake_q && install_valid);
  assign install_pop = tp_trk_wake_pop_i && install_sel;
  assign wake_pop = tp_trk_wake_pop_i && !install_sel;

  assign trk_tp_wake_valid_o = install_sel || wake_valid;
  assign trk_tp_wake_trk_o = install_sel ? install_trk : wake_trk;
  assign trk_tp_wake_op_o = install_sel ? TP_OP_INSTALL : wake_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_install_q <= 1'b0;
      keep_wake_q    <= 1'b0;
    end else begin
      keep_install_q <= install_sel && !tp_trk_wake_pop_i;
      keep_wake_q    <= !install_sel && wake_valid && !tp_trk_wake_pop_i;
    end
  end

  // Each group has its own copy, loaded only while one of its trackers is busy. That covers
  // every set waiter of the next cycle, because no tracker waits on a set in the cycle after
  // it was free, and it keeps the copies apart in synthesis.
  always_comb begin
    group_busy = '0;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      if (!free[trk]) group_busy[trk>>GROUP_BITS] = 1'b1;
    end
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group_end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_end_valid_q[group] <= '0;
      end else if ((group_busy[group] && (end_valid_d != '0)) || (group_end_valid_q[group] != '0))
      begin
        group_end_valid_q[group] <= group_busy[group] ? end_valid_d : '0;
      end
    end

    for (genvar src = 0; src < NUM_ENDS; src++) begin : g_end
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_end_set_q[group][src] <= '0;
        end else if (group_busy[group] && end_valid_d[src]) begin
          group_end_set_q[group][src] <= end_set_d[src];
        end
      end
    end
  end

  // ISSUE CHANNELS
  lgn_tracker_issue #(
      .TRACKERS(TRACKERS)
  ) u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .attr_i              (attr),
      .way_i               (way),
      .link_i              (link),
      .vic_line_i          (vic_line),
      .touch_valid_i       (out_q.valid),
      .touch_trk_i         (out_q.out.trk),
      .wake_rdy_i          (wake_rdy),
      .wake_fail_i         (wake_fail),
      .da_rdy_i            (da_rdy),
      .rsp_rdy_i           (rsp_rdy),
      .rsp_err_i           (rsp_err),
      .lb_rdy_i            (lb_rdy),
      .lb_vic_i            (lb_vic),
      .ar_rdy_i            (ar_rdy),
      .aw_rdy_i            (aw_rdy),
      .aw_vic_i            (aw_vic),
      .rd_done_i           (rd_done),
      .wake_load_o         (wake_load),
      .wake_fire_o         (wake_fire),
      .da_load_o           (da_load),
      .da_fire_o           (da_fire),
      .rsp_load_o          (rsp_load),
      .rsp_fire_o          (rsp_fire),
      .lb_load_o           (lb_load),
      .lb_fire_o           (lb_fire),
      .ar_load_o           (ar_load),
      .ar_fire_o           (ar_fire),
      .aw_load_o           (aw_load),
      .aw_fire_o           (aw_fire),
      .rd_count_o          (rd_count),
      .trk_tp_wake_valid_o (wake_valid),
      .trk_tp_wake_trk_o   (wake_trk),
      .trk_tp_wake_op_o    (wake_op),
      .tp_trk_wake_pop_i   (wake_pop),
      .trk_da_req_valid_o  (trk_da_req_valid_o),
      .da_trk_req_ready_i  (da_trk_req_ready_i),
      .trk_da_req_o        (trk_da_req_o),
      .trk_tp_withhold_o   (trk_tp_withhold_o),
      .trk_rsp_valid_o     (trk_rsp_valid_o),
      .rsp_trk_ready_i     (rsp_trk_ready_i),
      .trk_rsp_o           (trk_rsp_o),
      .trk_lbuf_rsp_valid_o(trk_lbuf_rsp_valid_o),
      .lbuf_trk_rsp_ready_i(lbuf_trk_rsp_ready_i),
      .trk_lbuf_rsp_o      (trk_lbuf_rsp_o),
      .trk_axi_rd_valid_o  (trk_axi_rd_valid_o),
      .axi_trk_rd_ready_i  (axi_trk_rd_ready_i),
      .trk_axi_rd_o        (trk_axi_rd_o),
      .trk_axi_wr_valid_o  (trk_axi_wr_valid_o),
      .axi_trk_wr_ready_i  (axi_trk_wr_ready_i),
      .trk_axi_wr_o        (trk_axi_wr_o)
  );

  // The count covers reads from the issue slot until their fill is in the line buffer.
  assign rd_done = lbuf_trk_fill_done_valid_i &&
      trk_bit(NUM_TRK'(rd_out), lbuf_trk_fill_done_i.trk);

  // BUSY COUNTS
  // The allocation of the cycle arrives late from the ingress, so it only chooses between
  // the count and the count plus one after the popcount.
  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      busy_read_vec[trk] = busy_stay[trk] && (attr[trk].kind == KIND_READ);
      busy_write_vec[trk] = busy_stay[trk] &&
          ((attr[trk].kind == KIND_WRITE) || (attr[trk].kind == KIND_STASH));
      busy_maint_vec[trk] = busy_stay[trk] && (attr[trk].kind == KIND_MAINT);
    end
  end

  assign busy_read_base  = popcount(NUM_TRK'(busy_read_vec));
  assign busy_write_base = popcount(NUM_TRK'(busy_write_vec));
  assign busy_maint_base = popcount(NUM_TRK'(busy_maint_vec));
  assign busy_read_inc   = busy_read_base + COUNT_W'(1);
  assign busy_write_inc  = busy_write_base + COUNT_W'(1);
  assign busy_maint_inc  = busy_maint_base + COUNT_W'(1);

  assign alloc_read  = ing_trk_alloc_valid_i && (ing_trk_alloc_attr_i.kind == KIND_READ);
  assign alloc_write = ing_trk_alloc_valid_i &&
      ((ing_trk_alloc_attr_i.kind == KIND_WRITE) || (ing_trk_alloc_attr_i.kind == KIND_STASH));
  assign alloc_maint = ing_trk_alloc_valid_i && (ing_trk_alloc_attr_i.kind == KIND_MAINT);

  assign busy_read_d  = alloc_read ? busy_read_inc : busy_read_base;
  assign busy_write_d = alloc_write ? busy_write_inc : busy_write_base;
  assign busy_maint_d = alloc_maint ? busy_maint_inc : busy_maint_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_read_q  <= '0;
      busy_write_q <= '0;
      busy_maint_q <= '0;
    end else begin
      busy_read_q  <= busy_read_d;
      busy_write_q <= busy_write_d;
      busy_maint_q <= busy_maint_d;
    end
  end

  // ERROR EVENTS
  lgn_tracker_err #(
      .TRACKERS(TRACKERS)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bdone_i    (bdone_vec_q),
      .bdone_err_i(bdone_err_q),
      .aw_out_i   (aw_out),
      .aw_vic_i   (aw_vic),
      .fill_i     (fill_vec),
      .fill_err_i (lbuf_trk_fill_done_i.err),
      .rd_out_i   (rd_out),
      .line_i     (line),
      .vic_line_i (vic_line),
      .err_hold_o (err_hold),
      .trk_err_o  (trk_err_o)
  );

  // OUTPUTS
  assign trk_ing_free_o = free;
  assign trk_ing_busy_read_o = busy_read_q;
  assign trk_ing_busy_write_o = busy_write_q;
  assign trk_ing_busy_maint_o = busy_maint_q;
  assign trk_tp_attr_o = attr[tp_trk_attr_trk_i];


  // The tracker on the wake port has an attribute port of its own, read by the registered
  // install and wake picks. Through the shared port its attributes would follow the
  // issue's source choice, and the pop decided from them loads the wake pick in the same
  // cycle.
  assign trk_tp_wake_attr_o = install_sel ? attr[install_trk] : attr[wake_trk];
  assign trk_tp_repair_attr_o = attr[tp_trk_repair_trk_i];
  assign trk_mt_out_valid_o = out_q.valid;
  assign trk_mt_out_o = out_q.out;
  assign trk_mt_wr_pending_o = wr_pending;
  assign trk_mt_alloc_busy_o = way_busy;

endmodule
