// Assertions on the tracker handshakes, address entries and memory order.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_tracker_chk
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned GROUP_BITS = 4,
    parameter int unsigned NUM_ENDS = 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned NUM_GROUPS = (TRACKERS + (1 << GROUP_BITS) - 1) >> GROUP_BITS,
    localparam int unsigned NUM_OUT_KINDS = 1 << $bits(lgn_tp_out_e),
    localparam int unsigned OUT_FIELDS_W = NUM_OUT_KINDS + WAY_W + 2 + LINE_ADDR_W + TRK_W + 1,
    localparam int unsigned SEARCH_W = 2 + 2 * TRK_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic              [  TRK_W:0] trk_ing_busy_read_o,
    input logic              [  TRK_W:0] trk_ing_busy_write_o,
    input logic              [  TRK_W:0] trk_ing_busy_maint_o,
    input logic                          ing_trk_alloc_valid_i,
    input logic              [TRK_W-1:0] ing_trk_alloc_trk_i,
    input logic                          trk_tp_wake_valid_o,
    input logic              [TRK_W-1:0] trk_tp_wake_trk_o,
    input lgn_tp_op_e                    trk_tp_wake_op_o,
    input lgn_trk_attr_t                 trk_tp_wake_attr_o,
    input logic                          tp_trk_wake_pop_i,
    input logic                          tp_out_valid_i,
    input lgn_tp_out_t                   tp_out_i,
    input logic                          trk_axi_rd_valid_o,
    input logic                          axi_trk_rd_ready_i,
    input lgn_mem_rd_t                   trk_axi_rd_o,
    input logic                          trk_axi_wr_valid_o,
    input logic                          axi_trk_wr_ready_i,
    input lgn_mem_wr_t                   trk_axi_wr_o,
    input logic                          axi_trk_bdone_valid_i,
    input lgn_mem_done_t                 axi_trk_bdone_i,
    input logic                          lbuf_trk_fill_done_valid_i,
    input lgn_mem_done_t                 lbuf_trk_fill_done_i,
    input logic                          lbuf_trk_vic_done_valid_i,
    input logic              [TRK_W-1:0] lbuf_trk_vic_done_trk_i,
    input logic                          trk_lbuf_rsp_valid_o,
    input logic                          lbuf_trk_rsp_ready_i,
    input lgn_lbuf_rsp_req_t             trk_lbuf_rsp_o,
    input logic              [PARITIES-1:0] trk_da_req_valid_o,
    input logic              [PARITIES-1:0] da_trk_req_ready_i,
    input lgn_da_req_t       [PARITIES-1:0] trk_da_req_o,
    input logic                          trk_tp_withhold_o,
    input logic                          trk_rsp_valid_o,
    input logic                          rsp_trk_ready_i,
    input lgn_slice_rsp_t                trk_rsp_o,

    // SEARCH KEYS AT T4
    input logic [LINE_ADDR_W-1:0] tp_trk_look_line_t4_i,
    input logic [      TRK_W-1:0] tp_trk_vic_link_t4_i,

    // INTERNAL STATE
    input logic [TRACKERS-1:0]                  free,
    input logic [TRACKERS-1:0]                  lentry,
    input logic [TRACKERS-1:0]                  tail,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] line,
    input logic [TRACKERS-1:0]                  vic_valid,
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] vic_line,
    input logic [TRACKERS-1:0]                  vic_wait,
    input logic [TRACKERS-1:0]                  alloc_busy,
    input logic [TRACKERS-1:0][      WAY_W-1:0] way,
    input logic [TRACKERS-1:0][      TRK_W-1:0] link,
    input logic [TRACKERS-1:0]                  rd_out,
    input logic [TRACKERS-1:0]                  aw_out,
    input logic [    TRK_W:0]                  rd_count_q,
    input logic [TRACKERS-1:0]                  err_hold,
    input logic [TRACKERS-1:0]                  install_pend,
    input logic [TRACKERS-1:0]                  out_sel_q,
    input logic [(1 << $bits(lgn_tp_out_e))-1:0] out_kind_q,
    input logic [TRACKERS-1:0]                  reader_inc_q,
    input logic [TRACKERS-1:0]                  lose_tail_q,
    input lgn_trk_attr_t [TRACKERS-1:0]         attr,

    // GROUP COPIES
    input logic                                 out_valid_q,
    input logic [    OUT_FIELDS_W+SEARCH_W-1:0] group_out_q,        // copy of the T5 group
    input logic [             OUT_FIELDS_W-1:0] out_fields_q,
    input logic [                 SEARCH_W-1:0] search_d,           // search results at T4
    input logic [TRACKERS-1:0]                  bdone_vec_q,
    input logic                                 bdone_err_q,
    input logic [  NUM_GROUPS-1:0]              group_bdone_err_q,
    input logic [    NUM_ENDS-1:0]              end_valid_d,
    input logic [    NUM_ENDS-1:0][SET_BITS-1:0] end_set_d,
    input logic [  NUM_GROUPS-1:0][NUM_ENDS-1:0] group_end_valid_q,
    input logic [  NUM_GROUPS-1:0][NUM_ENDS-1:0][SET_BITS-1:0] group_end_set_q,
    input logic                                 out_join_q
);

  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
  } tail_key_t;

  typedef struct packed {
    logic                valid;
    logic [SET_BITS-1:0] set;
    logic [WAY_W-1:0]    way;
  } way_key_t;

  tail_key_t tail_seen[TRACKERS];  // keys as counted in tail_pairs
  way_key_t way_seen[TRACKERS];
  int unsigned tail_pairs;  // pairs of entries with one tail line
  int unsigned way_pairs;  // pairs of allocations on one set and way
  logic rd_order_conflict;
  logic wr_order_conflict;
  logic [TRK_W:0] busy_total;

  // SCANS
  // Pair counts are updated from the entries that changed, each compared with the rest,
  // so a cycle costs O(TRACKERS). The update runs at the falling edge, when the entry flops
  // are stable, so the assertions at the next rising edge see the counts of that cycle.
  // The loops are kept rolled, because unrolled they would add 16,000 statements to the
  // slice model.
  // verilator lint_off BLKSEQ
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      /* verilator unroll_disable */
      for (int trk = 0; trk < TRACKERS; trk++) begin
        tail_seen[trk] = '0;
        way_seen[trk]  = '0;
      end
      tail_pairs = 0;
      way_pairs  = 0;
    end else begin
      /* verilator unroll_disable */
      for (int trk = 0; trk < TRACKERS; trk++) begin
        tail_key_t tail_now;
        way_key_t  way_now;

        tail_now.valid = lentry[trk] && tail[trk];
        tail_now.line  = tail_now.valid ? line[trk] : '0;
        if (tail_now != tail_seen[trk]) begin
          if (tail_seen[trk].valid) begin
            /* verilator unroll_disable */
            for (int other = 0; other < TRACKERS; other++) begin
              if ((other != trk) && (tail_seen[other] == tail_seen[trk])) tail_pairs--;
            end
          end
          tail_seen[trk] = tail_now;
          if (tail_now.valid) begin
            /* verilator unroll_disable */
            for (int other = 0; other < TRACKERS; other++) begin
              if ((other != trk) && (tail_seen[other] == tail_now)) tail_pairs++;
            end
          end
        end

        way_now.valid = alloc_busy[trk];
        way_now.set   = way_now.valid ? line[trk][SET_BITS-1:0] : '0;
        way_now.way   = way_now.valid ? way[trk] : '0;
        if (way_now != way_seen[trk]) begin
          if (way_seen[trk].valid) begin
            /* verilator unroll_disable */
            for (int other = 0; other < TRACKERS; other++) begin
              if ((other != trk) && (way_seen[other] == way_seen[trk])) way_pairs--;
            end
          end
          way_seen[trk] = way_now;
          if (way_now.valid) begin
            /* verilator unroll_disable */
            for (int other = 0; other < TRACKERS; other++) begin
              if ((other != trk) && (way_seen[other] == way_now)) way_pairs++;
            end
          end
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  assign busy_total = (TRK_W + 1)'($countones(~free));

  // Searched only in a cycle with a handshake, the only time the assertions read them.
  always_comb begin
    rd_order_conflict = 1'b0;
    if (trk_axi_rd_valid_o && axi_trk_rd_ready_i) begin
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (vic_valid[trk] && (vic_line[trk] == trk_axi_rd_o.line)) begin
          rd_order_conflict = 1'b1;
        end
      end
    end
  end

  // A write-back only waits for older write-backs of its line, and those do not wait.
  always_comb begin
    wr_order_conflict = 1'b0;
    if (trk_axi_wr_valid_o && axi_trk_wr_ready_i) begin
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (vic_valid[trk] && (vic_line[trk] == trk_axi_wr_o.line) &&
            (TRK_W'(trk) != trk_axi_wr_o.trk) &&
            ((trk_axi_wr_o.src == LB_REQ) || !vic_wait[trk])) begin
          wr_order_conflict = 1'b1;
        end
      end
    end
  end

  // WAKE PORT
  a_wake_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_tp_wake_valid_o |-> trk_tp_wake_attr_o == attr[trk_tp_wake_trk_o]);

  // ALLOCATION
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_trk_alloc_valid_i |-> trk_bit(NUM_TRK'(free), ing_trk_alloc_trk_i));

  a_free_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free & (lentry | vic_valid | alloc_busy | rd_out | aw_out)) == '0);

  a_err_line_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free & err_hold) == '0);

  // A second event of one kind for a tracker whose first still waits would be merged.
  a_err_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_err.bresp_new & u_err.bresp_pend_q) == '0) &&
      ((u_err.rresp_new & u_err.rresp_pend_q) == '0));

  a_busy_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_ing_busy_read_o + trk_ing_busy_write_o + trk_ing_busy_maint_o) == busy_total);

  a_request_outcome_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_out_valid_i && (tp_out_i.kind <= TP_OUT_FILL_FAIL)) |->
      !trk_bit(NUM_TRK'(free), tp_out_i.trk));

  // INSTALLS
  a_install_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_out_valid_i && (tp_out_i.kind == TP_OUT_INSTALL)) |->
      trk_bit(NUM_TRK'(install_pend), tp_out_i.trk));

  a_install_sent_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_tp_wake_valid_o && tp_trk_wake_pop_i && (trk_tp_wake_op_o == TP_OP_INSTALL)) |->
      trk_bit(NUM_TRK'(install_pend), trk_tp_wake_trk_o));

  a_install_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free & install_pend) == '0);

  // ADDRESS ENTRIES AND BUSY WAYS
  // OUTCOME REGISTER
  // The write-back searches take the lookup's line and victim holder from the tag pipeline's
  // T4 registers, and their results are read only for the outcomes below.
  a_look_line_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_out_valid_i && (tp_out_i.kind inside {TP_OUT_MISS, TP_OUT_NO_ALLOC, TP_OUT_VIC_HIT,
                                                 TP_OUT_VIC_WAIT})) |->
      (tp_trk_look_line_t4_i == tp_out_i.line));

  a_vic_link_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tp_out_valid_i && (tp_out_i.kind inside {TP_OUT_VIC_HIT, TP_OUT_VIC_WAIT})) |->
      (tp_trk_vic_link_t4_i == tp_out_i.link));

  // A reader is counted on the holder at T5, while the holder still has its victim entry
  a_reader_holder_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (reader_inc_q & (free | ~vic_valid)) == '0);

  // The entries apply a join only to a parked or replay outcome. The register also loads
  // the outcome bus in the cycle after a valid outcome, so the join bit counts only with
  // valid.
  a_join_parked_or_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_join_q |-> (out_kind_q[TP_OUT_PARKED] || out_kind_q[TP_OUT_REPLAY]));

  a_out_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(out_sel_q) && $onehot0(out_kind_q) && $onehot0(reader_inc_q) &&
      $onehot0(lose_tail_q));

  // Sweep steps carry no tracker, so only request and install outcomes are checked
  a_out_select_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((out_kind_q[int'(TP_OUT_FILL_FAIL):0] != '0) || out_kind_q[TP_OUT_INSTALL]) |->
      (out_sel_q & free) == '0);

  // GROUP COPIES
  // The entries read their group's copies, which must hold the outcome of the T5 register
  // and the B error of the registered completion.
  logic bdone_err_copied;

  always_comb begin
    bdone_err_copied = 1'b1;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      if (bdone_vec_q[trk] && group_bdone_err_q[trk>>GROUP_BITS] != bdone_err_q) begin
        bdone_err_copied = 1'b0;
      end
    end
  end

  a_group_out_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> group_out_q == {out_fields_q, $past(search_d)});

  // ENDS OF ALLOCATIONS
  localparam int unsigned END_HISTORY = 3;

  logic [END_HISTORY-1:0][NUM_ENDS-1:0] end_valid_past;
  logic [END_HISTORY-1:0][NUM_ENDS-1:0][SET_BITS-1:0] end_set_past;
  logic [TRACKERS-1:0] busy_past;
  logic end_copied;
  logic end_unseen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_past <= '0;
      end_set_past   <= '0;
      busy_past      <= '0;
    end else begin
      end_valid_past <= {end_valid_past[END_HISTORY-2:0], end_valid_d};
      end_set_past   <= {end_set_past[END_HISTORY-2:0], end_set_d};
      busy_past      <= ~free;
    end
  end

  // Every tracker busy in the cycle of an allocation end finds it in its group's copy
  always_comb begin
    end_copied = 1'b1;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      for (int src = 0; src < NUM_ENDS; src++) begin
        if (busy_past[trk] &&
            (group_end_valid_q[trk>>GROUP_BITS][src] != end_valid_past[0][src] ||
             (end_valid_past[0][src] &&
              group_end_set_q[trk>>GROUP_BITS][src] != end_set_past[0][src]))) begin
          end_copied = 1'b0;
        end
      end
    end
  end

  a_group_end_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_copied);

  // A set waiter compares only the ends applied after its own T5. An end of its set
  // applied in the three cycles before was decided after its busy-way query, and the tag
  // pipeline must replay such a lookup, or the waiter would never be woken. The set of the
  // outcome in T5 is end_set_d[0].
  always_comb begin
    end_unseen = 1'b0;
    for (int age = 0; age < END_HISTORY; age++) begin
      for (int src = 0; src < NUM_ENDS; src++) begin
        if (end_valid_past[age][src] && end_set_past[age][src] == end_set_d[0]) begin
          end_unseen = 1'b1;
        end
      end
    end
  end

  a_set_wait_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && out_kind_q[TP_OUT_SET_WAIT] |-> !end_unseen);

  // FILL SLOTS
  // A fill refused for 16 cycles withholds the tag pipeline's issue, and the bound below is
  // the one the architecture states for a fill in its slot.
  localparam int unsigned REFUSE_LIMIT = 16;
  localparam int unsigned REFUSE_BOUND = 80;

  int unsigned refused[PARITIES];

  for (genvar parity = 0; parity < PARITIES; parity++) begin : g_fill_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refused[parity] <= 0;
      end else begin
        refused[parity] <= (trk_da_req_valid_o[parity] && !da_trk_req_ready_i[parity]) ?
            refused[parity] + 1 : 0;
      end
    end

    a_fill_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trk_da_req_valid_o[parity] |->
        trk_da_req_o[parity].line == line[trk_da_req_o[parity].trk] &&
        trk_da_req_o[parity].line[0] == 1'(parity));

    a_fill_withhold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refused[parity] == REFUSE_LIMIT |-> trk_tp_withhold_o);

    a_fill_refuse_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) refused[parity] <= REFUSE_BOUND);

    a_da_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (trk_da_req_valid_o[parity] && !da_trk_req_ready_i[parity]) |=>
        (trk_da_req_valid_o[parity] && $stable(
        trk_da_req_o[parity]
    )));
  end

  a_withhold_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_tp_withhold_o |-> refused[0] >= REFUSE_LIMIT || refused[1] >= REFUSE_LIMIT);

  a_one_fill_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(trk_da_req_valid_o & da_trk_req_ready_i));

  a_group_bdone_err_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bdone_err_copied);

  a_one_tail_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_pairs == 0);

  a_one_allocation_per_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) way_pairs == 0);

  // MEMORY ORDER AND READ LIMIT
  a_read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_count_q <= (TRK_W + 1)'(TRACKERS * 3 / 4));

  a_no_read_behind_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_axi_rd_valid_o && axi_trk_rd_ready_i) |-> !rd_order_conflict);

  a_no_write_behind_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_axi_wr_valid_o && axi_trk_wr_ready_i) |-> !wr_order_conflict);

  a_fill_done_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_trk_fill_done_valid_i |-> trk_bit(NUM_TRK'(rd_out), lbuf_trk_fill_done_i.trk));

  a_bdone_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_trk_bdone_valid_i |-> trk_bit(NUM_TRK'(aw_out), axi_trk_bdone_i.trk));

  a_vic_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_trk_vic_done_valid_i |-> trk_bit(NUM_TRK'(vic_valid), lbuf_trk_vic_done_trk_i));

  // HANDSHAKES
  a_wake_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_tp_wake_valid_o && !tp_trk_wake_pop_i) |=>
      (trk_tp_wake_valid_o && $stable(
      trk_tp_wake_trk_o
  ) && $stable(
      trk_tp_wake_op_o
  )));

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_axi_rd_valid_o && !axi_trk_rd_ready_i) |=>
      (trk_axi_rd_valid_o && $stable(
      trk_axi_rd_o
  )));

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_axi_wr_valid_o && !axi_trk_wr_ready_i) |=>
      (trk_axi_wr_valid_o && $stable(
      trk_axi_wr_o
  )));

  a_lbuf_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_lbuf_rsp_valid_o && !lbuf_trk_rsp_ready_i) |=>
      (trk_lbuf_rsp_valid_o && $stable(
      trk_lbuf_rsp_o
  )));

  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_rsp_valid_o && !rsp_trk_ready_i) |=>
      (trk_rsp_valid_o && $stable(
      trk_rsp_o
  )));

  // STATE DUMP
  // The testbench's cycle watchdog asks for it through DPI, because the bench cannot reach
  // into a slice that is verilated as its own block.
  import "DPI-C" function int lgn_dump_requested();

  logic [TRACKERS-1:0][3:0] entry_state;

  for (genvar trk = 0; trk < TRACKERS; trk++) begin : g_state
    assign entry_state[trk] = 4'(g_trk[trk].u_entry.state_q);
  end

  function automatic string state_name(logic [3:0] state);
    case (state)
      4'd0: return "FREE";
      4'd1: return "PIPE";
      4'd2: return "WAKE";
      4'd3: return "PARKED";
      4'd4: return "SET_WAIT";
      4'd5: return "VIC_RD";
      4'd6: return "VIC_WAIT";
      4'd7: return "FILL";
      4'd8: return "INSTALL";
      4'd9: return "HIT";
      4'd10: return "NA_WRITE";
      4'd11: return "RSP";
      4'd12: return "LB_RSP";
      4'd13: return "DONE";
      default: return $sformatf("%0d", state);
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (lgn_dump_requested() != 0) begin
      $display("DUMP %m: %0d trackers busy, %0d memory reads out", busy_total, rd_count_q);
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (!free[trk]) begin
          $display("DUMP %m: tracker %0d %s line %h way %0d link %0d%s%s%s%s%s", trk, state_name(
                   entry_state[trk]), line[trk], way[trk], link[trk],
                   lentry[trk] ? (tail[trk] ? " tail" : " entry") : "", vic_valid[trk] ? $sformatf
                   (" victim %h%s", vic_line[trk], vic_wait[trk] ? " waits" : "") : "",
                   alloc_busy[trk] ? " allocating" : "", rd_out[trk] ? " read-out" : "",
                   aw_out[trk] ? " write-out" : "");
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_tracker lgn_tracker_chk #(
    .SETS      (SETS),
    .TRACKERS  (TRACKERS),
    .GROUP_BITS(GROUP_BITS),
    .NUM_ENDS  (NUM_ENDS)
) u_lgn_tracker_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .trk_ing_busy_read_o       (trk_ing_busy_read_o),
    .trk_ing_busy_write_o      (trk_ing_busy_write_o),
    .trk_ing_busy_maint_o      (trk_ing_busy_maint_o),
    .ing_trk_alloc_valid_i     (ing_trk_alloc_valid_i),
    .ing_trk_alloc_trk_i       (ing_trk_alloc_trk_i),
    .trk_tp_wake_valid_o       (trk_tp_wake_valid_o),
    .trk_tp_wake_trk_o         (trk_tp_wake_trk_o),
    .trk_tp_wake_op_o          (trk_tp_wake_op_o),
    .trk_tp_wake_attr_o        (trk_tp_wake_attr_o),
    .tp_trk_wake_pop_i         (tp_trk_wake_pop_i),
    .tp_out_valid_i            (tp_out_valid_i),
    .tp_out_i                  (tp_out_i),
    .tp_trk_look_line_t4_i     (tp_trk_look_line_t4_i),
    .tp_trk_vic_link_t4_i      (tp_trk_vic_link_t4_i),
    .trk_axi_rd_valid_o        (trk_axi_rd_valid_o),
    .axi_trk_rd_ready_i        (axi_trk_rd_ready_i),
    .trk_axi_rd_o              (trk_axi_rd_o),
    .trk_axi_wr_valid_o        (trk_axi_wr_valid_o),
    .axi_trk_wr_ready_i        (axi_trk_wr_ready_i),
    .trk_axi_wr_o              (trk_axi_wr_o),
    .axi_trk_bdone_valid_i     (axi_trk_bdone_valid_i),
    .axi_trk_bdone_i           (axi_trk_bdone_i),
    .lbuf_trk_fill_done_valid_i(lbuf_trk_fill_done_valid_i),
    .lbuf_trk_fill_done_i      (lbuf_trk_fill_done_i),
    .lbuf_trk_vic_done_valid_i (lbuf_trk_vic_done_valid_i),
    .lbuf_trk_vic_done_trk_i   (lbuf_trk_vic_done_trk_i),
    .trk_lbuf_rsp_valid_o      (trk_lbuf_rsp_valid_o),
    .lbuf_trk_rsp_ready_i      (lbuf_trk_rsp_ready_i),
    .trk_lbuf_rsp_o            (trk_lbuf_rsp_o),
    .trk_da_req_valid_o        (trk_da_req_valid_o),
    .da_trk_req_ready_i        (da_trk_req_ready_i),
    .trk_da_req_o              (trk_da_req_o),
    .trk_tp_withhold_o         (trk_tp_withhold_o),
    .trk_rsp_valid_o           (trk_rsp_valid_o),
    .rsp_trk_ready_i           (rsp_trk_ready_i),
    .trk_rsp_o                 (trk_rsp_o),
    .free                      (free),
    .lentry                    (lentry),
    .tail                      (tail),
    .line                      (line),
    .vic_valid                 (vic_valid),
    .vic_line                  (vic_line),
    .vic_wait                  (vic_wait),
    .alloc_busy                (way_busy),
    .way                       (way),
    .link                      (link),
    .rd_out                    (rd_out),
    .aw_out                    (aw_out),
    .rd_count_q                (rd_count),
    .err_hold                  (err_hold),
    .install_pend              (install_pend_q),
    .out_sel_q                 (out_sel_q),
    .out_kind_q                (out_kind),
    .reader_inc_q              (reader_inc_q),
    .lose_tail_q               (lose_tail_q),
    .attr                      (attr),
    .out_valid_q               (out_q.valid),
    .group_out_q               (group_out_q[out_q.out.trk>>GROUP_BITS]),
    .out_fields_q              ({
      out_kind,
      out_q.out.way,
      out_q.out.need_fill,
      out_q.out.victim_wb,
      out_q.out.victim_line,
      out_q.out.link,
      out_q.out.joins
    }),
    .search_d                  ({link_vic_ok, order_hit, order_trk, vic_order_hit, vic_order_trk}),
    .bdone_vec_q               (bdone_vec_q),
    .bdone_err_q               (bdone_err_q),
    .group_bdone_err_q         (group_bdone_err_q),
    .end_valid_d               (end_valid_d),
    .end_set_d                 (end_set_d),
    .group_end_valid_q         (group_end_valid_q),
    .group_end_set_q           (group_end_set_q),
    .out_join_q                (out_q.valid && out_q.out.joins)
);
