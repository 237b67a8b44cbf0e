// One tracker entry as tracker 0 of the address CAM, the other CAM entries free.
module lgn_tracker_entry_env
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned NUM_ENDS = NUM_BANKS + 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned NUM_OUT_KINDS = 1 << $bits(lgn_tp_out_e),
    localparam int unsigned OBSERVED_W = 25 + $bits(lgn_trk_attr_t) + WAY_W + TRK_W + NUM_BANKS + LINE_ADDR_W +
        $bits(lgn_cam_rsp_t) + NUM_WAYS + NUM_WAYS * TRK_W + 2 * TRK_W
) (
    input logic clk_i,
    input logic rst_ni,

    // ENTRY INPUTS
    input logic                               alloc_i,
    input lgn_trk_attr_t                      alloc_attr_i,
    input logic                               out_valid_i,
    input logic                               kind_valid_i,
    input lgn_tp_out_e                        kind_i,
    input logic          [        WAY_W-1:0]  out_way_i,
    input logic                               out_need_fill_i,
    input logic                               out_victim_wb_i,
    input logic          [  LINE_ADDR_W-1:0]  out_victim_line_i,
    input logic          [        TRK_W-1:0]  out_link_i,
    input logic                               out_join_i,
    input logic                               out_link_vic_ok_i,
    input logic                               out_mo_hit_i,
    input logic          [        TRK_W-1:0]  out_mo_trk_i,
    input logic                               out_vic_order_hit_i,
    input logic          [        TRK_W-1:0]  out_vic_order_trk_i,
    input logic                               lose_tail_i,
    input logic                               reader_inc_i,
    input logic                               reader_dec_i,
    input logic                               fill_done_i,
    input logic                               fill_err_i,
    input logic                               vic_done_i,
    input logic                               bdone_i,
    input logic                               bdone_err_i,
    input logic                               rsp_done_i,
    input logic          [    NUM_BEATS-1:0]  hit_beats_i,
    input logic          [    NUM_BEATS-1:0]  fill_beats_i,
    input logic          [    NUM_BANKS-1:0]  fill_banks_i,
    input logic          [     NUM_ENDS-1:0]  end_valid_i,
    input logic          [     NUM_ENDS-1:0][SET_BITS-1:0] end_set_i,
    input logic          [      NUM_TRK-1:0]  lentry_i,
    input logic          [      NUM_TRK-1:0]  vic_valid_i,
    input logic          [      NUM_TRK-1:0]  vic_cap_i,
    input logic                               wake_load_i,
    input logic                               wake_fire_i,
    input logic                               da_load_i,
    input logic                               da_fire_i,
    input logic                               rsp_load_i,
    input logic                               rsp_fire_i,
    input logic                               lb_load_i,
    input logic                               lb_fire_i,
    input logic                               ar_load_i,
    input logic                               ar_fire_i,
    input logic                               aw_load_i,
    input logic                               aw_fire_i,
    input logic                               err_hold_i,

    // OTHER CAM ENTRIES
    input logic [NUM_TRK-1:1]                  cam_lentry_i,
    input logic [NUM_TRK-1:1]                  cam_tail_i,
    input logic [NUM_TRK-1:1][LINE_ADDR_W-1:0] cam_line_i,
    input logic [NUM_TRK-1:0]                  cam_vic_valid_i,
    input logic [NUM_TRK-1:0]                  cam_vic_cap_i,
    input logic [NUM_TRK-1:0]                  cam_vic_end_i,
    input logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] cam_vic_line_i,
    input logic [NUM_TRK-1:0]                  cam_alloc_busy_i,
    input logic [NUM_TRK-1:0][      WAY_W-1:0] cam_way_i,
    input logic [NUM_TRK-1:0]                  cam_vic_wait_i,

    // CAM LOOKUP AND SEARCHES
    input logic                    lookup_valid_i,
    input logic [LINE_ADDR_W-1:0]  lookup_line_i,
    input logic [      TRK_W-1:0]  lookup_trk_i,
    input logic [LINE_ADDR_W-1:0]  busy_line_i,
    input logic [LINE_ADDR_W-1:0]  out_line_i,
    input logic [LINE_ADDR_W-1:0]  search_victim_line_i,
    input logic [      TRK_W-1:0]  out_trk_i,
    input logic [      TRK_W-1:0]  search_link_i,
    input logic                    pend_victim_i,
    input logic [LINE_ADDR_W-1:0]  pend_victim_line_i,
    input logic [      TRK_W-1:0]  pend_trk_i,

    output logic [OBSERVED_W-1:0] observed_o
);

  typedef struct packed {
    logic                           free;
    logic                           busy_stay;
    lgn_trk_attr_t                  attr;
    logic [WAY_W-1:0]               way;
    logic [TRK_W-1:0]               link;
    logic                           alloc_busy;
    logic                           alloc_end;
    logic [NUM_BANKS-1:0]           end_bank;
    logic                           lentry;
    logic                           vic_valid;
    logic                           vic_cap;
    logic                           vic_end;
    logic [LINE_ADDR_W-1:0]         vic_line;
    logic                           vic_wait;
    logic                           wr_pending;
    logic                           rd_out;
    logic                           aw_out;
    logic                           wake_rdy;
    logic                           wake_fail;
    logic                           da_rdy;
    logic                           rsp_rdy;
    logic                           rsp_err;
    logic                           lb_rdy;
    logic                           lb_vic;
    logic                           ar_rdy;
    logic                           aw_rdy;
    logic                           aw_vic;
    lgn_cam_rsp_t                   lookup_rsp;
    logic [NUM_WAYS-1:0]            busy_ways;
    logic [NUM_WAYS-1:0][TRK_W-1:0] busy_trk;
    logic                           link_vic_ok;
    logic                           order_hit;
    logic [TRK_W-1:0]               order_trk;
    logic                           vic_order_hit;
    logic [TRK_W-1:0]               vic_order_trk;
  } observed_t;  // entry outputs without the tail bit, and the CAM outputs

  // OUTCOME KIND
  // The tracker registers the kind one-hot.
  logic [NUM_OUT_KINDS-1:0] out_kind;
  assign out_kind = kind_valid_i ? (NUM_OUT_KINDS'(1) << kind_i) : '0;

  // OBSERVED OUTPUTS
  // They are registered here, so that no compared net is also a state net of the entry,
  // which the partitions would otherwise cut twice.
  observed_t entry_observed;
  observed_t observed_q;
  logic      entry_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      observed_q <= '0;
    end else begin
      observed_q <= entry_observed;
    end
  end

  assign observed_o = observed_q;

  if ($bits(observed_t) != OBSERVED_W) begin : g_width_check
    $error("observed outputs are %0d bits, the port %0d", $bits(observed_t), OBSERVED_W);
  end

  lgn_tracker_entry #(
      .SETS    (SETS),
      .NUM_ENDS(NUM_ENDS)
  ) u_entry (
      .clk_i,
      .rst_ni,
      .alloc_i,
      .alloc_attr_i,
      .out_valid_i,
      .out_kind_i         (out_kind),
      .out_way_i,
      .out_need_fill_i,
      .out_victim_wb_i,
      .out_victim_line_i,
      .out_link_i,
      .out_join_i         (out_join_i),
      .out_link_vic_ok_i,
      .out_mo_hit_i,
      .out_mo_trk_i,
      .out_vic_order_hit_i,
      .out_vic_order_trk_i,
      .lose_tail_i,
      .reader_inc_i,
      .reader_dec_i,
      .fill_done_i,
      .fill_err_i,
      .vic_done_i,
      .bdone_i,
      .bdone_err_i,
      .rsp_done_i,
      .hit_beats_i,
      .fill_beats_i,
      .fill_banks_i,
      .end_valid_i,
      .end_set_i,
      .lentry_i,
      .vic_valid_i,
      .vic_cap_i,
      .wake_load_i,
      .wake_fire_i,
      .da_load_i,
      .da_fire_i,
      .rsp_load_i,
      .rsp_fire_i,
      .lb_load_i,
      .lb_fire_i,
      .ar_load_i,
      .ar_fire_i,
      .aw_load_i,
      .aw_fire_i,
      .err_hold_i,
      .free_o             (entry_observed.free),
      .busy_stay_o        (entry_observed.busy_stay),
      .attr_o             (entry_observed.attr),
      .way_o              (entry_observed.way),
      .link_o             (entry_observed.link),
      .alloc_busy_o       (entry_observed.alloc_busy),
      .alloc_end_o        (entry_observed.alloc_end),
      .end_bank_o         (entry_observed.end_bank),
      .lentry_o           (entry_observed.lentry),
      .tail_o             (entry_tail),
      .vic_valid_o        (entry_observed.vic_valid),
      .vic_cap_o          (entry_observed.vic_cap),
      .vic_end_o          (entry_observed.vic_end),
      .vic_line_o         (entry_observed.vic_line),
      .vic_wait_o         (entry_observed.vic_wait),
      .wr_pending_o       (entry_observed.wr_pending),
      .rd_out_o           (entry_observed.rd_out),
      .aw_out_o           (entry_observed.aw_out),
      .wake_rdy_o         (entry_observed.wake_rdy),
      .wake_fail_o        (entry_observed.wake_fail),
      .da_rdy_o           (entry_observed.da_rdy),
      .rsp_rdy_o          (entry_observed.rsp_rdy),
      .rsp_err_o          (entry_observed.rsp_err),
      .lb_rdy_o           (entry_observed.lb_rdy),
      .lb_vic_o           (entry_observed.lb_vic),
      .ar_rdy_o           (entry_observed.ar_rdy),
      .aw_rdy_o           (entry_observed.aw_rdy),
      .aw_vic_o           (entry_observed.aw_vic)
  );

  // ENTRY AS CAM TRACKER 0
  logic [NUM_TRK-1:0]                  cam_lentry;
  logic [NUM_TRK-1:0]                  cam_tail;
  logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] cam_line;

  assign cam_lentry = {cam_lentry_i, entry_observed.lentry};
  assign cam_tail   = {cam_tail_i, entry_tail};
  assign cam_line   = {cam_line_i, entry_observed.attr.line};

  lgn_tracker_cam #(
      .SETS(SETS)
  ) u_cam (
      .clk_i,
      .rst_ni,
      .lentry_i          (cam_lentry),
      .tail_i            (cam_tail),
      .line_i            (cam_line),
      .vic_valid_i       (cam_vic_valid_i),
      .vic_cap_i         (cam_vic_cap_i),
      .vic_end_i         (cam_vic_end_i),
      .vic_line_i        (cam_vic_line_i),
      .alloc_busy_i      (cam_alloc_busy_i),
      .way_i             (cam_way_i),
      .lookup_valid_i,
      .lookup_line_i,
      .lookup_trk_i,
      .lookup_rsp_o      (entry_observed.lookup_rsp),
      .busy_line_i,
      .busy_ways_o       (entry_observed.busy_ways),
      .busy_trk_o        (entry_observed.busy_trk),
      .out_line_i,
      .out_victim_line_i (search_victim_line_i),
      .out_trk_i,
      .out_link_i        (search_link_i),
      .pend_victim_i,
      .pend_victim_line_i,
      .pend_trk_i,
      .link_vic_ok_o     (entry_observed.link_vic_ok),
      .order_hit_o       (entry_observed.order_hit),
      .order_trk_o       (entry_observed.order_trk),
      .vic_order_hit_o   (entry_observed.vic_order_hit),
      .vic_order_trk_o   (entry_observed.vic_order_trk),
      .vic_wait_i        (cam_vic_wait_i)
  );
endmodule
