// One tracker entry with a one-hot outcome kind and a join only on a parked or replay outcome.
module lgn_tracker_entry_join_env
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned NUM_ENDS = NUM_BANKS + 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned NUM_OUT_KINDS = 1 << $bits(lgn_tp_out_e),
    localparam int unsigned OBSERVED_W = 23 + $bits(lgn_trk_attr_t) + WAY_W + TRK_W + NUM_BANKS + LINE_ADDR_W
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
    input logic                               join_i,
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

    output logic [OBSERVED_W-1:0] observed_o
);

  typedef struct packed {
    logic                   free;
    logic                   busy_stay;
    lgn_trk_attr_t          attr;
    logic [WAY_W-1:0]       way;
    logic [TRK_W-1:0]       link;
    logic                   alloc_busy;
    logic                   alloc_end;
    logic [NUM_BANKS-1:0]   end_bank;
    logic                   lentry;
    logic                   tail;
    logic                   vic_valid;
    logic                   vic_cap;
    logic                   vic_end;
    logic [LINE_ADDR_W-1:0] vic_line;
    logic                   vic_wait;
    logic                   wr_pending;
    logic                   rd_out;
    logic                   aw_out;
    logic                   wake_rdy;
    logic                   wake_fail;
    logic                   da_rdy;
    logic                   rsp_rdy;
    logic                   rsp_err;
    logic                   lb_rdy;
    logic                   lb_vic;
    logic                   ar_rdy;
    logic                   aw_rdy;
    logic                   aw_vic;
  } observed_t;

  // OUTCOME KIND AND JOIN
  // The tracker registers the kind one-hot, and the tag pipeline marks a join only on a
  // parked or replay outcome.
  logic [NUM_OUT_KINDS-1:0] out_kind;
  logic                     out_join;

  assign out_kind = kind_valid_i ? (NUM_OUT_KINDS'(1) << kind_i) : '0;
  assign out_join = join_i && (out_kind[TP_OUT_PARKED] || out_kind[TP_OUT_REPLAY]);

  // OBSERVED OUTPUTS
  // They are registered here, so that no compared net is also a state net of the entry,
  // which the partitions would otherwise cut twice.
  observed_t entry_observed;
  observed_t observed_q;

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
      .out_join_i         (out_join),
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
      .tail_o             (entry_observed.tail),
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
endmodule
