// One tracker: request progress, address entries, memory steps and response.
module lgn_tracker_entry
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned TRACKERS = NUM_TRK,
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
    input logic                     out_link_vic_ok_i,
    input logic                     out_mo_hit_i,
    input logic [        TRK_W-1:0] out_mo_trk_i,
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
    input logic [TRACKERS-1:0] lentry_i,
    input logic [TRACKERS-1:0] vic_valid_i,
    input logic [TRACKERS-1:0] vic_cap_i,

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
    output logic                            busy_stay_o,   // busy next cycle, allocation aside
    output lgn_trk_attr_t                   attr_o,
    output logic          [      WAY_W-1:0] way_o,
    output logic          [      TRK_W-1:0] link_o,
    output logic                            alloc_busy_o,
    output logic                            alloc_end_o,
    output logic          [  NUM_BANKS-1:0] end_bank_o,
    output logic                            lentry_o,
    output logic                            tail_o,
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

  // Entry fields beside the state, loaded with it
  typedef struct packed {
    logic [WAY_W-1:0]     way;
    logic                 alloc;
    logic                 lentry;
    logic                 tail;
    logic [TRK_W-1:0]     link;
    logic                 vic_valid;
    logic                 vic_cap;
    logic [READERS_W-1:0] readers;
    mem_e                 ar;
    mem_e                 aw;
    logic                 aw_vic;
    logic                 vic_wait;   // write-back behind an older one of its line
    logic [TRK_W-1:0]     vic_link;
    logic                 mo_wait;
    logic [NUM_BEATS-1:0] beats;
    logic                 sel;        // held by the issue slot of the current step
    logic                 issued;     // step handed over, completion pending
    logic                 fail;       // failed fill, way to be invalidated
    logic                 rsp_err;
    logic                 hit_write;
  } entry_t;

  state_e                          state_q;
  state_e                          state_d;
  entry_t                          entry_q;
  entry_t                          entry_d;
  logic                            entry_en;
  lgn_trk_attr_t                   attr_q;
  logic          [LINE_ADDR_W-1:0] vic_line_q;
  logic          [LINE_ADDR_W-1:0] vic_line_d;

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
  logic                            link_gone;
  logic                            link_vic_gone;
  logic                            vic_link_gone;
  logic                            link_vic_cap;
  logic                            park_join;
  logic                            wait_event;
  logic                            take_entry;
  logic                            slot_event;

  assign is_maint = attr_q.kind == KIND_MAINT;
  assign is_read = attr_q.kind == KIND_READ;
  assign out_mine = out_valid_i && (state_q == ST_PIPE);

  // Waits on another tracker read its flags every cycle, so a wait that begins after the
  // entry it waits on has gone ends one cycle later instead of missing an end pulse.
  assign link_gone = !trk_bit(NUM_TRK'(lentry_i), entry_q.link);
  assign link_vic_gone = !trk_bit(NUM_TRK'(vic_valid_i), entry_q.link);
  assign vic_link_gone = !trk_bit(NUM_TRK'(vic_valid_i), entry_q.vic_link);
  assign link_vic_cap = trk_bit(NUM_TRK'(vic_cap_i), entry_q.link);

  // DATA ARRAY BEATS
  assign hit_left = entry_q.beats & ~hit_beats_i;
  assign fill_left = entry_q.beats & ~fill_beats_i;
  assign hit_complete = (state_q == ST_HIT) && ((entry_q.beats & hit_beats_i) != '0) && (hit_left == '0);
  assign install_complete = (state_q == ST_INSTALL) && ((entry_q.beats & fill_beats_i) != '0) &&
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
    if (state_q == ST_SET_WAIT) begin
      for (int src = 0; src < NUM_ENDS; src++) begin
        if (end_valid_i[src] && (end_set_i[src] == attr_q.line[SET_BITS-1:0])) begin
          set_end_hit = 1'b1;
        end
      end
    end
  end

  // ENTRY ENDS
  assign fill_event = fill_done_i && (entry_q.ar == MEM_OUT);
  assign bdone_event = bdone_i && (entry_q.aw == MEM_OUT);
  assign vic_end_o = bdone_event && entry_q.aw_vic;
  assign alloc_end_o = install_complete;

  // The join decision is made once for the outcome tracker, from its own state.
  assign park_join = out_valid_i && out_join_i;

  // FREE
  assign free_evt = (state_q == ST_DONE) && !entry_q.vic_valid && (entry_q.aw == MEM_NONE) &&
      (entry_q.ar == MEM_NONE) && (entry_q.readers == '0) && !entry_q.alloc && !entry_q.lentry && !err_hold_i;

  // ENTRY EVENTS
  // The flops load only in a cycle with an event for this entry. Without one the next state
  // equals the current state, so an entry that waits on memory or on a link stays closed.
  assign wait_event = ((state_q == ST_PARKED) && link_gone) ||
      ((state_q == ST_VIC_WAIT) && link_vic_gone) || set_end_hit ||
      (entry_q.mo_wait && link_vic_gone) || (entry_q.vic_wait && vic_link_gone);
  assign slot_event = wake_load_i || wake_fire_i || da_load_i || da_fire_i || rsp_load_i ||
      rsp_fire_i || lb_load_i || lb_fire_i || ar_load_i || ar_fire_i || aw_load_i || aw_fire_i;
  assign entry_en = ((state_q != ST_FREE) || alloc_i) && (alloc_i || out_mine ||
      lose_tail_i || reader_inc_i || reader_dec_i || fill_event || vic_done_i || bdone_event ||
      rsp_done_i || (hit_beats_i != '0) || (fill_beats_i != '0) || wait_event || slot_event ||
      free_evt);

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    entry_d = entry_q;
    vic_line_d = vic_line_q;
    take_entry = 1'b0;
    if (entry_en) begin
      entry_d.readers = entry_q.readers + READERS_W'(reader_inc_i) - READERS_W'(reader_dec_i);

      // outcome of the tag pipeline
      if (out_mine && is_maint) begin
        case (1'b1)
          out_kind_i[TP_OUT_MT_WB]: begin
            entry_d.vic_valid = 1'b1;
            entry_d.vic_cap = 1'b0;
            vic_line_d = out_victim_line_i;
            entry_d.vic_wait = out_vic_order_hit_i;
            entry_d.vic_link = out_vic_order_trk_i;
            state_d = ST_DONE;
          end
          out_kind_i[TP_OUT_MT_DONE], out_kind_i[TP_OUT_MT_BUSY]: state_d = ST_DONE;
          default: ;
        endcase
      end else if (out_mine) begin
        case (1'b1)
          out_kind_i[TP_OUT_READ_HIT], out_kind_i[TP_OUT_WRITE_HIT]: begin
            state_d = ST_HIT;
            entry_d.beats = attr_q.beats;
            entry_d.hit_write = out_kind_i[TP_OUT_WRITE_HIT];
            entry_d.lentry = 1'b0;
            entry_d.tail = 1'b0;
          end
          out_kind_i[TP_OUT_MISS]: begin
            entry_d.alloc = 1'b1;
            entry_d.way   = out_way_i;
            if (out_victim_wb_i) begin
              entry_d.vic_valid = 1'b1;
              entry_d.vic_cap = 1'b0;
              vic_line_d = out_victim_line_i;
              entry_d.vic_wait = out_vic_order_hit_i;
              entry_d.vic_link = out_vic_order_trk_i;
            end
            take_entry = 1'b1;
            if (out_need_fill_i) begin
              state_d = ST_FILL;
              entry_d.ar = MEM_PEND;
              entry_d.mo_wait = out_mo_hit_i;
              entry_d.link = out_mo_trk_i;
            end else begin
              state_d = ST_INSTALL;
              entry_d.beats = '1;
              entry_d.issued = 1'b0;
            end
          end
          out_kind_i[TP_OUT_NO_ALLOC]: begin
            take_entry = 1'b1;
            entry_d.mo_wait = out_mo_hit_i;
            entry_d.link = out_mo_trk_i;
            if (is_read) begin
              state_d = ST_FILL;
              entry_d.ar = MEM_PEND;
            end else begin
              state_d = ST_NA_WRITE;
              entry_d.aw = MEM_PEND;
              entry_d.aw_vic = 1'b0;
            end
          end
          out_kind_i[TP_OUT_PARKED], out_kind_i[TP_OUT_REPLAY]: begin
            // A request reissued for a stale lookup or an ended link takes the line entry
            // first, so that a younger request to its line, issued before the reissue, parks
            // behind it instead of overtaking it. A chain head that meets its own chain was
            // handed a stale forwarded outcome and keeps its entry.
            if (park_join) begin
              entry_d.lentry = 1'b1;
              entry_d.tail = 1'b1;
              entry_d.link = out_link_i;
              state_d = ST_PARKED;
            end else begin
              take_entry = 1'b1;
              state_d = ST_WAKE;
            end
          end
          out_kind_i[TP_OUT_SET_WAIT]: begin
            take_entry = 1'b1;
            state_d = ST_SET_WAIT;
          end
          out_kind_i[TP_OUT_VIC_HIT]: begin
            if (!out_link_vic_ok_i) begin
              state_d = ST_WAKE;
            end else begin
              entry_d.link = out_link_i;
              entry_d.issued = 1'b0;
              state_d = ST_VIC_RD;
              entry_d.lentry = 1'b0;
              entry_d.tail = 1'b0;
            end
          end
          out_kind_i[TP_OUT_VIC_WAIT]: begin
            // The entry keeps younger requests to the line behind this write, which would
            // otherwise miss as soon as the write-back ends and overtake it.
            take_entry = 1'b1;
            if (!out_link_vic_ok_i) begin
              state_d = ST_WAKE;
            end else begin
              entry_d.link = out_link_i;
              state_d = ST_VIC_WAIT;
            end
          end
          out_kind_i[TP_OUT_FILL_FAIL]: begin
            if (entry_q.fail) begin
              entry_d.alloc = 1'b0;
              entry_d.lentry = 1'b0;
              entry_d.tail = 1'b0;
              entry_d.fail = 1'b0;
              state_d = ST_DONE;
            end
          end
          default: ;
        endcase
      end

      // a request without the line entry takes it
      if (take_entry && !entry_q.lentry) begin
        entry_d.lentry = 1'b1;
        entry_d.tail   = 1'b1;
      end

      // waiting trackers
      if ((state_q == ST_PARKED) && link_gone) begin
        state_d = ST_WAKE;
      end
      if ((state_q == ST_VIC_WAIT) && link_vic_gone) begin
        state_d = ST_WAKE;
      end
      if (set_end_hit) begin
        state_d = ST_WAKE;
      end
      if (entry_q.mo_wait && link_vic_gone) begin
        entry_d.mo_wait = 1'b0;
      end
      if (entry_q.vic_wait && vic_link_gone) begin
        entry_d.vic_wait = 1'b0;
      end
      if (lose_tail_i) begin
        entry_d.tail = 1'b0;
      end

      // memory read
      if (ar_load_i) begin
        entry_d.ar = MEM_SEL;
      end
      if (ar_fire_i) begin
        entry_d.ar = MEM_OUT;
      end
      if (fill_event) begin
        entry_d.ar = MEM_NONE;
        entry_d.issued = 1'b0;
        if (entry_q.alloc) begin
          if (fill_err_i) begin
            state_d = ST_RSP;
            entry_d.rsp_err = 1'b1;
            entry_d.fail = 1'b1;
          end else begin
            state_d = ST_INSTALL;
            entry_d.beats = '1;
          end
        end else begin
          entry_d.lentry = 1'b0;
          entry_d.tail = 1'b0;
          entry_d.rsp_err = fill_err_i;
          state_d = fill_err_i ? ST_RSP : ST_LB_RSP;
        end
      end

      // victim line and memory write
      if (vic_done_i && entry_q.vic_valid && !entry_q.vic_cap) begin
        entry_d.vic_cap = 1'b1;
        entry_d.aw = MEM_PEND;
        entry_d.aw_vic = 1'b1;
      end
      if (aw_load_i) begin
        entry_d.aw = MEM_SEL;
      end
      if (aw_fire_i) begin
        entry_d.aw = MEM_OUT;
      end
      if (bdone_event) begin
        entry_d.aw = MEM_NONE;
        if (entry_q.aw_vic) begin
          entry_d.vic_valid = 1'b0;
        end else begin
          entry_d.lentry = 1'b0;
          entry_d.tail = 1'b0;
          entry_d.rsp_err = bdone_err_i;
          state_d = ST_RSP;
        end
      end

      // data array beats
      if ((state_q == ST_HIT) && ((entry_q.beats & hit_beats_i) != '0)) begin
        entry_d.beats = hit_left;
        if (hit_complete) begin
          entry_d.rsp_err = 1'b0;
          state_d = entry_q.hit_write ? ST_RSP : ST_DONE;
        end
      end
      if ((state_q == ST_INSTALL) && ((entry_q.beats & fill_beats_i) != '0)) begin
        entry_d.beats = fill_left;
        if (install_complete) begin
          entry_d.alloc = 1'b0;
          entry_d.lentry = 1'b0;
          entry_d.tail = 1'b0;
          entry_d.issued = 1'b0;
          entry_d.rsp_err = 1'b0;
          state_d = is_read ? ST_LB_RSP : ST_RSP;
        end
      end

      // issue slots
      if (wake_load_i || da_load_i || rsp_load_i || lb_load_i) begin
        entry_d.sel = 1'b1;
      end
      if (wake_fire_i) begin
        entry_d.sel = 1'b0;
        state_d = ST_PIPE;
      end
      if (da_fire_i || lb_fire_i) begin
        entry_d.sel = 1'b0;
        entry_d.issued = 1'b1;
      end
      if (rsp_fire_i) begin
        entry_d.sel = 1'b0;
        state_d = entry_q.fail ? ST_WAKE : ST_DONE;
      end
      if (rsp_done_i && ((state_q == ST_LB_RSP) || (state_q == ST_VIC_RD))) begin
        entry_d.issued = 1'b0;
        state_d = ST_DONE;
      end

      // release and allocation
      if (free_evt) begin
        state_d = ST_FREE;
        entry_d.alloc = 1'b0;
        entry_d.lentry = 1'b0;
        entry_d.tail = 1'b0;
        entry_d.vic_valid = 1'b0;
        entry_d.vic_cap = 1'b0;
        entry_d.readers = '0;
        entry_d.ar = MEM_NONE;
        entry_d.aw = MEM_NONE;
        entry_d.aw_vic = 1'b0;
        entry_d.mo_wait = 1'b0;
        entry_d.vic_wait = 1'b0;
        entry_d.beats = '0;
        entry_d.sel = 1'b0;
        entry_d.issued = 1'b0;
        entry_d.fail = 1'b0;
        entry_d.rsp_err = 1'b0;
        entry_d.hit_write = 1'b0;
      end
      if (alloc_i) begin
        state_d = ST_PIPE;
      end
    end
  end

  // STATE FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_FREE;
      entry_q <= '0;
      vic_line_q <= '0;
    end else if (entry_en) begin
      state_q <= state_d;
      entry_q <= entry_d;
      vic_line_q <= vic_line_d;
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
  assign busy_stay_o = (state_q != ST_FREE) && !free_evt;
  assign attr_o = attr_q;
  assign way_o = entry_q.way;
  assign link_o = entry_q.link;
  assign alloc_busy_o = entry_q.alloc;
  assign lentry_o = entry_q.lentry;
  assign tail_o = entry_q.tail;
  assign vic_valid_o = entry_q.vic_valid;
  assign vic_cap_o = entry_q.vic_cap;
  assign vic_line_o = vic_line_q;
  assign vic_wait_o = entry_q.vic_wait;
  assign wr_pending_o = entry_q.vic_valid || (entry_q.aw != MEM_NONE);
  assign rd_out_o = entry_q.ar == MEM_OUT;
  assign aw_out_o = entry_q.aw == MEM_OUT;

  assign wake_rdy_o = (state_q == ST_WAKE) && !entry_q.sel;
  assign wake_fail_o = entry_q.fail;
  assign da_rdy_o = (state_q == ST_INSTALL) && !entry_q.sel && !entry_q.issued;
  assign rsp_rdy_o = (state_q == ST_RSP) && !entry_q.sel;
  assign rsp_err_o = entry_q.rsp_err;
  assign lb_rdy_o = ((state_q == ST_LB_RSP) || ((state_q == ST_VIC_RD) && link_vic_cap)) &&
      !entry_q.sel && !entry_q.issued;
  assign lb_vic_o = state_q == ST_VIC_RD;
  assign ar_rdy_o = (entry_q.ar == MEM_PEND) && !entry_q.mo_wait;
  assign aw_rdy_o = (entry_q.aw == MEM_PEND) && (entry_q.aw_vic ? !entry_q.vic_wait : !entry_q.mo_wait);
  assign aw_vic_o = entry_q.aw_vic;

endmodule
