// One tracker: request progress, address entries, memory steps and response.
module lgn_tracker_entry
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned NUM_ENDS = NUM_BANKS + 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned READERS_W = TRK_W + 1,
    localparam int unsigned NUM_OUT_KINDS = 1 << $bits(lgn_tp_out_e)
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input logic          alloc_i,
    input lgn_trk_attr_t alloc_attr_i,

    // OUTCOME FOR THIS TRACKER
    input logic                     out_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_OUT_KINDS-1:0] out_kind_i,           // one-hot by outcome, top codes unused
    // verilator lint_on UNUSEDSIGNAL
    input logic [        WAY_W-1:0] out_way_i,
    input logic                     out_need_fill_i,
    input logic                     out_victim_wb_i,
    input logic [  LINE_ADDR_W-1:0] out_victim_line_i,
    input logic [        TRK_W-1:0] out_link_i,
    input logic                     out_join_i,
    input logic [        TRK_W-1:0] out_tail_trk_i,
    input logic                     out_link_vic_ok_i,
    input logic                     out_mo_hit_i,
    input logic [        TRK_W-1:0] out_mo_trk_i,
    input logic                     out_set_end_i,
    input logic                     out_vic_order_hit_i,
    input logic [        TRK_W-1:0] out_vic_order_trk_i,

    // REQUESTS FROM OTHER TRACKERS
    input logic lose_tail_i,
    input logic reader_inc_i,
    input logic reader_dec_i,

    // MEMORY, LINE BUFFER AND DATA ARRAY EVENTS
    input logic                               fill_done_i,
    input logic                               fill_err_i,
    input logic                               vic_done_i,
    input logic                               bdone_i,
    input logic                               bdone_err_i,
    input logic                               rsp_done_i,
    input logic [NUM_BEATS-1:0]               hit_beats_i,
    input logic [NUM_BEATS-1:0]               fill_beats_i,
    input logic [NUM_BANKS-1:0]               fill_banks_i,
    input logic [ NUM_ENDS-1:0]               end_valid_i,
    input logic [ NUM_ENDS-1:0][SET_BITS-1:0] end_set_i,

    // STATE OF OTHER TRACKERS
    input logic [NUM_TRK-1:0] line_end_i,
    input logic [NUM_TRK-1:0] vic_end_i,
    input logic [NUM_TRK-1:0] vic_cap_i,

    // ISSUE SLOTS
    input logic wake_load_i,
    input logic wake_fire_i,
    input logic da_load_i,
    input logic da_fire_i,
    input logic rsp_load_i,
    input logic rsp_fire_i,
    input logic lb_load_i,
    input logic lb_fire_i,
    input logic ar_load_i,
    input logic ar_fire_i,
    input logic aw_load_i,
    input logic aw_fire_i,
    input logic err_hold_i,   // an error event still reads this entry's line

    // STATE
    output logic                            free_o,
    output logic                            pipe_o,
    output logic                            busy_next_o,
    output lgn_kind_e                       kind_next_o,
    output lgn_trk_attr_t                   attr_o,
    output logic          [      WAY_W-1:0] way_o,
    output logic          [      TRK_W-1:0] link_o,
    output logic                            alloc_busy_o,
    output logic                            alloc_end_o,
    output logic          [  NUM_BANKS-1:0] end_bank_o,
    output logic                            lentry_o,
    output logic                            tail_o,
    output logic                            line_end_o,
    output logic                            line_end_evt_o,
    output logic                            vic_valid_o,
    output logic                            vic_cap_o,
    output logic                            vic_end_o,
    output logic          [LINE_ADDR_W-1:0] vic_line_o,
    output logic                            vic_wait_o,
    output logic                            wr_pending_o,
    output logic                            rd_out_o,
    output logic                            aw_out_o,

    // ISSUE REQUESTS
    output logic wake_rdy_o,
    output logic wake_fail_o,
    output logic da_rdy_o,
    output logic rsp_rdy_o,
    output logic rsp_err_o,
    output logic lb_rdy_o,
    output logic lb_vic_o,
    output logic ar_rdy_o,
    output logic aw_rdy_o,
    output logic aw_vic_o
);

  typedef enum logic [3:0] {
    ST_FREE     = 4'd0,
    ST_PIPE     = 4'd1,   // queued or in the tag pipeline, outcome pending
    ST_WAKE     = 4'd2,   // reissue wanted
    ST_PARKED   = 4'd3,   // behind link in a line chain
    ST_SET_WAIT = 4'd4,
    ST_VIC_RD   = 4'd5,   // reads link's victim line once captured
    ST_VIC_WAIT = 4'd6,   // waits for link's write response
    ST_FILL     = 4'd7,   // memory read pending or outstanding
    ST_INSTALL  = 4'd8,   // fill written into the data array
    ST_HIT      = 4'd9,   // data array beats of a hit
    ST_NA_WRITE = 4'd10,  // write without allocation in flight
    ST_RSP      = 4'd11,  // ACK or ERROR to send
    ST_LB_RSP   = 4'd12,  // response from the line buffer
    ST_DONE     = 4'd13   // response handed over
  } state_e;

  typedef enum logic [1:0] {
    MEM_NONE = 2'd0,
    MEM_PEND = 2'd1,
    MEM_SEL  = 2'd2,  // in the issue slot
    MEM_OUT  = 2'd3
  } mem_e;

  state_e                          state_q;
  state_e                          state_d;
  lgn_trk_attr_t                   attr_q;
  logic          [      WAY_W-1:0] way_q;
  logic          [      WAY_W-1:0] way_d;
  logic                            alloc_q;
  logic                            alloc_d;
  logic                            lentry_q;
  logic                            lentry_d;
  logic                            tail_q;
  logic                            tail_d;
  logic          [      TRK_W-1:0] link_q;
  logic          [      TRK_W-1:0] link_d;
  logic                            vic_valid_q;
  logic                            vic_valid_d;
  logic                            vic_cap_q;
  logic                            vic_cap_d;
  logic          [LINE_ADDR_W-1:0] vic_line_q;
  logic          [LINE_ADDR_W-1:0] vic_line_d;
  logic          [  READERS_W-1:0] readers_q;
  logic          [  READERS_W-1:0] readers_d;
  mem_e                            ar_q;
  mem_e                            ar_d;
  mem_e                            aw_q;
  mem_e                            aw_d;
  logic                            aw_vic_q;
  logic                            aw_vic_d;
  logic                            vic_wait_q;  // write-back behind an older one of its line
  logic                            vic_wait_d;
  logic          [      TRK_W-1:0] vic_link_q;
  logic          [      TRK_W-1:0] vic_link_d;
  logic                            mo_wait_q;
  logic                            mo_wait_d;
  logic          [  NUM_BEATS-1:0] beats_q;
  logic          [  NUM_BEATS-1:0] beats_d;
  logic                            sel_q;  // held by the issue slot of the current step
  logic                            sel_d;
  logic                            issued_q;  // step handed over, completion pending
  logic                            issued_d;
  logic                            fail_q;  // failed fill, way to be invalidated
  logic                            fail_d;
  logic                            rsp_err_q;
  logic                            rsp_err_d;
  logic                            hit_write_q;
  logic                            hit_write_d;

  logic                            is_maint;
  logic                            is_read;
  logic                            out_mine;
  logic                            free_evt;
  logic                            set_end_hit;
  logic          [  NUM_BEATS-1:0] hit_left;
  logic          [  NUM_BEATS-1:0] fill_left;
  logic                            hit_complete;
  logic                            install_complete;
  logic                            fill_event;
  logic                            bdone_event;
  logic                            out_end;
  logic                            link_line_end;
  logic                            link_vic_end;
  logic                            link_vic_cap;
  logic                            park_join;

  assign is_maint = attr_q.kind == KIND_MAINT;
  assign is_read = attr_q.kind == KIND_READ;
  assign out_mine = out_valid_i && (state_q == ST_PIPE);

  assign link_line_end = line_end_i[link_q];
  assign link_vic_end = vic_end_i[link_q];
  assign link_vic_cap = vic_cap_i[link_q];

  // DATA ARRAY BEATS
  assign hit_left = beats_q & ~hit_beats_i;
  assign fill_left = beats_q & ~fill_beats_i;
  assign hit_complete = (state_q == ST_HIT) && ((beats_q & hit_beats_i) != '0) && (hit_left == '0);
  assign install_complete = (state_q == ST_INSTALL) && ((beats_q & fill_beats_i) != '0) &&
      (fill_left == '0);

  // The completing bank carries the set of the ended allocation to the set waiters.
  always_comb begin
    end_bank_o = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (install_complete && fill_banks_i[bank]) begin
        end_bank_o = '0;
        end_bank_o[bank] = 1'b1;
      end
    end
  end

  // SET WAKE
  always_comb begin
    set_end_hit = 1'b0;
    for (int src = 0; src < NUM_ENDS; src++) begin
      if (end_valid_i[src] && (end_set_i[src] == attr_q.line[SET_BITS-1:0])) begin
        set_end_hit = 1'b1;
      end
    end
  end

  // ENTRY ENDS
  assign fill_event = fill_done_i && (ar_q == MEM_OUT);
  assign bdone_event = bdone_i && (aw_q == MEM_OUT);
  assign out_end = out_mine && !is_maint && lentry_q && (
      out_kind_i[TP_OUT_READ_HIT] || out_kind_i[TP_OUT_WRITE_HIT] ||
      (out_kind_i[TP_OUT_VIC_HIT] && out_link_vic_ok_i) ||
      (out_kind_i[TP_OUT_FILL_FAIL] && fail_q));

  assign line_end_evt_o = lentry_q && (install_complete || (fill_event && !alloc_q) ||
                                       (bdone_event && !aw_vic_q));
  assign line_end_o = line_end_evt_o || out_end;
  assign vic_end_o = bdone_event && aw_vic_q;
  assign alloc_end_o = install_complete;

  // The join decision is made once for the outcome tracker, from its own state.
  assign park_join = out_valid_i && out_join_i;

  // FREE
  assign free_evt = (state_q == ST_DONE) && !vic_valid_q && (aw_q == MEM_NONE) &&
      (ar_q == MEM_NONE) && (readers_q == '0) && !alloc_q && !lentry_q && !err_hold_i;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    way_d = way_q;
    alloc_d = alloc_q;
    lentry_d = lentry_q;
    tail_d = tail_q;
    link_d = link_q;
    vic_valid_d = vic_valid_q;
    vic_cap_d = vic_cap_q;
    vic_line_d = vic_line_q;
    readers_d = readers_q + READERS_W'(reader_inc_i) - READERS_W'(reader_dec_i);
    ar_d = ar_q;
    aw_d = aw_q;
    aw_vic_d = aw_vic_q;
    mo_wait_d = mo_wait_q;
    vic_wait_d = vic_wait_q;
    vic_link_d = vic_link_q;
    beats_d = beats_q;
    sel_d = sel_q;
    issued_d = issued_q;
    fail_d = fail_q;
    rsp_err_d = rsp_err_q;
    hit_write_d = hit_write_q;

    // outcome of the tag pipeline
    if (out_mine && is_maint) begin
      unique case (1'b1)
        out_kind_i[TP_OUT_MT_WB]: begin
          vic_valid_d = 1'b1;
          vic_cap_d = 1'b0;
          vic_line_d = out_victim_line_i;
          vic_wait_d = out_vic_order_hit_i;
          vic_link_d = out_vic_order_trk_i;
          state_d = ST_DONE;
        end
        out_kind_i[TP_OUT_MT_DONE], out_kind_i[TP_OUT_MT_BUSY]: state_d = ST_DONE;
        default: ;
      endcase
    end else if (out_mine) begin
      unique case (1'b1)
        out_kind_i[TP_OUT_READ_HIT], out_kind_i[TP_OUT_WRITE_HIT]: begin
          state_d = ST_HIT;
          beats_d = attr_q.beats;
          hit_write_d = out_kind_i[TP_OUT_WRITE_HIT];
          lentry_d = 1'b0;
          tail_d = 1'b0;
        end
        out_kind_i[TP_OUT_MISS]: begin
          alloc_d = 1'b1;
          way_d   = out_way_i;
          if (out_victim_wb_i) begin
            vic_valid_d = 1'b1;
            vic_cap_d   = 1'b0;
            vic_line_d  = out_victim_line_i;
            vic_wait_d  = out_vic_order_hit_i;
            vic_link_d  = out_vic_order_trk_i;
          end
          if (out_need_fill_i) begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            state_d = ST_FILL;
            ar_d = MEM_PEND;
            mo_wait_d = out_mo_hit_i;
            link_d = out_mo_trk_i;
          end else begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            state_d  = ST_INSTALL;
            beats_d  = '1;
            issued_d = 1'b0;
          end
        end
        out_kind_i[TP_OUT_NO_ALLOC]: begin
          if (park_join) begin
            lentry_d = 1'b1;
            tail_d   = 1'b1;
            link_d   = out_tail_trk_i;
            state_d  = ST_PARKED;
          end else begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            mo_wait_d = out_mo_hit_i;
            link_d = out_mo_trk_i;
            if (is_read) begin
              state_d = ST_FILL;
              ar_d = MEM_PEND;
            end else begin
              state_d = ST_NA_WRITE;
              aw_d = MEM_PEND;
              aw_vic_d = 1'b0;
            end
          end
        end
        out_kind_i[TP_OUT_PARKED], out_kind_i[TP_OUT_REPLAY]: begin
          // A request reissued for a stale lookup or an ended link takes the line entry
          // first, so that a younger request to its line, issued before the reissue, parks
          // behind it instead of overtaking it. A chain head that meets its own chain was
          // handed a stale forwarded outcome and keeps its entry.
          if (park_join) begin
            lentry_d = 1'b1;
            tail_d   = 1'b1;
            link_d   = out_tail_trk_i;
            state_d  = ST_PARKED;
          end else begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            state_d = ST_WAKE;
          end
        end
        out_kind_i[TP_OUT_SET_WAIT]: begin
          if (park_join) begin
            lentry_d = 1'b1;
            tail_d   = 1'b1;
            link_d   = out_tail_trk_i;
            state_d  = ST_PARKED;
          end else begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            state_d = out_set_end_i ? ST_WAKE : ST_SET_WAIT;
          end
        end
        out_kind_i[TP_OUT_VIC_HIT]: begin
          if (!out_link_vic_ok_i) begin
            state_d = ST_WAKE;
          end else begin
            link_d   = out_link_i;
            issued_d = 1'b0;
            state_d  = ST_VIC_RD;
            lentry_d = 1'b0;
            tail_d   = 1'b0;
          end
        end
        out_kind_i[TP_OUT_VIC_WAIT]: begin
          // The entry keeps younger requests to the line behind this write, which would
          // otherwise miss as soon as the write-back ends and overtake it.
          if (park_join) begin
            lentry_d = 1'b1;
            tail_d   = 1'b1;
            link_d   = out_tail_trk_i;
            state_d  = ST_PARKED;
          end else if (!out_link_vic_ok_i) begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            state_d = ST_WAKE;
          end else begin
            if (!lentry_q) begin
              lentry_d = 1'b1;
              tail_d   = 1'b1;
            end
            link_d  = out_link_i;
            state_d = ST_VIC_WAIT;
          end
        end
        out_kind_i[TP_OUT_FILL_FAIL]: begin
          if (fail_q) begin
            alloc_d  = 1'b0;
            lentry_d = 1'b0;
            tail_d   = 1'b0;
            fail_d   = 1'b0;
            state_d  = ST_DONE;
          end
        end
        default: ;
      endcase
    end

    // waiting trackers
    if ((state_q == ST_PARKED) && link_line_end) begin
      state_d = ST_WAKE;
    end
    if ((state_q == ST_VIC_WAIT) && link_vic_end) begin
      state_d = ST_WAKE;
    end
    if ((state_q == ST_SET_WAIT) && set_end_hit) begin
      state_d = ST_WAKE;
    end
    if (mo_wait_q && link_vic_end) begin
      mo_wait_d = 1'b0;
    end
    if (vic_wait_q && vic_end_i[vic_link_q]) begin
      vic_wait_d = 1'b0;
    end
    if (lose_tail_i) begin
      tail_d = 1'b0;
    end

    // memory read
    if (ar_load_i) begin
      ar_d = MEM_SEL;
    end
    if (ar_fire_i) begin
      ar_d = MEM_OUT;
    end
    if (fill_event) begin
      ar_d = MEM_NONE;
      issued_d = 1'b0;
      if (alloc_q) begin
        if (fill_err_i) begin
          state_d = ST_RSP;
          rsp_err_d = 1'b1;
          fail_d = 1'b1;
        end else begin
          state_d = ST_INSTALL;
          beats_d = '1;
        end
      end else begin
        lentry_d = 1'b0;
        tail_d = 1'b0;
        rsp_err_d = fill_err_i;
        state_d = fill_err_i ? ST_RSP : ST_LB_RSP;
      end
    end

    // victim line and memory write
    if (vic_done_i && vic_valid_q && !vic_cap_q) begin
      vic_cap_d = 1'b1;
      aw_d = MEM_PEND;
      aw_vic_d = 1'b1;
    end
    if (aw_load_i) begin
      aw_d = MEM_SEL;
    end
    if (aw_fire_i) begin
      aw_d = MEM_OUT;
    end
    if (bdone_event) begin
      aw_d = MEM_NONE;
      if (aw_vic_q) begin
        vic_valid_d = 1'b0;
      end else begin
        lentry_d = 1'b0;
        tail_d = 1'b0;
        rsp_err_d = bdone_err_i;
        state_d = ST_RSP;
      end
    end

    // data array beats
    if ((state_q == ST_HIT) && ((beats_q & hit_beats_i) != '0)) begin
      beats_d = hit_left;
      if (hit_complete) begin
        rsp_err_d = 1'b0;
        state_d   = hit_write_q ? ST_RSP : ST_DONE;
      end
    end
    if ((state_q == ST_INSTALL) && ((beats_q & fill_beats_i) != '0)) begin
      beats_d = fill_left;
      if (install_complete) begin
        alloc_d = 1'b0;
        lentry_d = 1'b0;
        tail_d = 1'b0;
        issued_d = 1'b0;
        rsp_err_d = 1'b0;
        state_d = is_read ? ST_LB_RSP : ST_RSP;
      end
    end

    // issue slots
    if (wake_load_i || da_load_i || rsp_load_i || lb_load_i) begin
      sel_d = 1'b1;
    end
    if (wake_fire_i) begin
      sel_d   = 1'b0;
      state_d = ST_PIPE;
    end
    if (da_fire_i || lb_fire_i) begin
      sel_d = 1'b0;
      issued_d = 1'b1;
    end
    if (rsp_fire_i) begin
      sel_d   = 1'b0;
      state_d = fail_q ? ST_WAKE : ST_DONE;
    end
    if (rsp_done_i && ((state_q == ST_LB_RSP) || (state_q == ST_VIC_RD))) begin
      issued_d = 1'b0;
      state_d  = ST_DONE;
    end

    // release and allocation
    if (free_evt) begin
      state_d = ST_FREE;
      alloc_d = 1'b0;
      lentry_d = 1'b0;
      tail_d = 1'b0;
      vic_valid_d = 1'b0;
      vic_cap_d = 1'b0;
      readers_d = '0;
      ar_d = MEM_NONE;
      aw_d = MEM_NONE;
      aw_vic_d = 1'b0;
      mo_wait_d = 1'b0;
      vic_wait_d = 1'b0;
      beats_d = '0;
      sel_d = 1'b0;
      issued_d = 1'b0;
      fail_d = 1'b0;
      rsp_err_d = 1'b0;
      hit_write_d = 1'b0;
    end
    if (alloc_i) begin
      state_d = ST_PIPE;
    end
  end

  // STATE FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_FREE;
      way_q <= '0;
      alloc_q <= 1'b0;
      lentry_q <= 1'b0;
      tail_q <= 1'b0;
      link_q <= '0;
      vic_valid_q <= 1'b0;
      vic_cap_q <= 1'b0;
      vic_line_q <= '0;
      readers_q <= '0;
      ar_q <= MEM_NONE;
      aw_q <= MEM_NONE;
      aw_vic_q <= 1'b0;
      mo_wait_q <= 1'b0;
      vic_wait_q <= 1'b0;
      vic_link_q <= '0;
      beats_q <= '0;
      sel_q <= 1'b0;
      issued_q <= 1'b0;
      fail_q <= 1'b0;
      rsp_err_q <= 1'b0;
      hit_write_q <= 1'b0;
    end else if (state_q != ST_FREE || alloc_i) begin
      state_q <= state_d;
      way_q <= way_d;
      alloc_q <= alloc_d;
      lentry_q <= lentry_d;
      tail_q <= tail_d;
      link_q <= link_d;
      vic_valid_q <= vic_valid_d;
      vic_cap_q <= vic_cap_d;
      vic_line_q <= vic_line_d;
      readers_q <= readers_d;
      ar_q <= ar_d;
      aw_q <= aw_d;
      aw_vic_q <= aw_vic_d;
      mo_wait_q <= mo_wait_d;
      vic_wait_q <= vic_wait_d;
      vic_link_q <= vic_link_d;
      beats_q <= beats_d;
      sel_q <= sel_d;
      issued_q <= issued_d;
      fail_q <= fail_d;
      rsp_err_q <= rsp_err_d;
      hit_write_q <= hit_write_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attr_q <= '0;
    end else if (alloc_i) begin
      attr_q <= alloc_attr_i;
    end
  end

  // OUTPUTS
  assign free_o = state_q == ST_FREE;
  assign pipe_o = state_q == ST_PIPE;
  assign busy_next_o = alloc_i || ((state_q != ST_FREE) && !free_evt);
  assign kind_next_o = alloc_i ? alloc_attr_i.kind : attr_q.kind;
  assign attr_o = attr_q;
  assign way_o = way_q;
  assign link_o = link_q;
  assign alloc_busy_o = alloc_q;
  assign lentry_o = lentry_q;
  assign tail_o = tail_q;
  assign vic_valid_o = vic_valid_q;
  assign vic_cap_o = vic_cap_q;
  assign vic_line_o = vic_line_q;
  assign vic_wait_o = vic_wait_q;
  assign wr_pending_o = vic_valid_q || (aw_q != MEM_NONE);
  assign rd_out_o = ar_q == MEM_OUT;
  assign aw_out_o = aw_q == MEM_OUT;

  assign wake_rdy_o = (state_q == ST_WAKE) && !sel_q;
  assign wake_fail_o = fail_q;
  assign da_rdy_o = (state_q == ST_INSTALL) && !sel_q && !issued_q;
  assign rsp_rdy_o = (state_q == ST_RSP) && !sel_q;
  assign rsp_err_o = rsp_err_q;
  assign lb_rdy_o = ((state_q == ST_LB_RSP) || ((state_q == ST_VIC_RD) && link_vic_cap)) &&
      !sel_q && !issued_q;
  assign lb_vic_o = state_q == ST_VIC_RD;
  assign ar_rdy_o = (ar_q == MEM_PEND) && !mo_wait_q;
  assign aw_rdy_o = (aw_q == MEM_PEND) && (aw_vic_q ? !vic_wait_q : !mo_wait_q);
  assign aw_vic_o = aw_vic_q;

endmodule
