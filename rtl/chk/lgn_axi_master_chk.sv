// Assertions on the AXI4 master channels and its per-ID bookkeeping.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_axi_master_chk
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic           axi_trk_rd_ready_o,
    input logic           axi_trk_bdone_valid_o,
    input logic           axi_lbuf_rd_ready_o,
    input logic           axi_mem_r_ready_o,
    input logic           axi_mem_b_ready_o,
    input logic           axi_mem_ar_valid_o,
    input logic           mem_axi_ar_ready_i,
    input lgn_axi_ax_t    axi_mem_ar_o,
    input logic           axi_mem_aw_valid_o,
    input logic           mem_axi_aw_ready_i,
    input lgn_axi_ax_t    axi_mem_aw_o,
    input logic           axi_mem_w_valid_o,
    input logic           mem_axi_w_ready_i,
    input lgn_axi_w_t     axi_mem_w_o,
    input logic           axi_lbuf_rd_valid_o,
    input logic           lbuf_axi_rd_ready_i,
    input lgn_lbuf_rd_t   axi_lbuf_rd_o,
    input logic           axi_lbuf_fill_valid_o,
    input logic           lbuf_axi_fill_ready_i,
    input lgn_fill_beat_t axi_lbuf_fill_o,
    input logic           trk_axi_wr_valid_i,
    input logic           axi_trk_wr_ready_o,
    input lgn_mem_wr_t    trk_axi_wr_i,

    // INTERNAL STATE
    input logic           [TRACKERS-1:0] rd_live_q,
    input logic           [TRACKERS-1:0] wr_live_q,
    input logic                          lbuf_data_fire,
    input logic                          desc_valid,
    input lgn_lbuf_beat_t                lbuf_axi_rd_i,
    input logic                          w_fire,
    input logic                          r_stray,
    input logic                          b_stray,
    input lgn_err_evt_t                  axi_err_o
);

  // POISON
  // Poison bits of the beats taken from the line buffer, in W order
  localparam int unsigned W_TRACK = 4;
  logic [W_TRACK-1:0] w_poison_q;
  logic [$clog2(W_TRACK+1)-1:0] w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_poison_q <= '0;
      w_count_q  <= '0;
    end else begin
      logic [W_TRACK-1:0] poison;
      logic [$clog2(W_TRACK+1)-1:0] count;
      poison = w_poison_q;
      count  = w_count_q;
      if (w_fire && count != '0) begin
        poison = poison >> 1;
        count  = count - 1'b1;
      end
      if (lbuf_data_fire && 32'(count) < W_TRACK) begin
        poison[$clog2(W_TRACK)'(count)] = |lbuf_axi_rd_i.poison;
        count = count + 1'b1;
      end
      w_poison_q <= poison;
      w_count_q  <= count;
    end
  end

  a_w_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_count_q != '0);

  a_w_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire && w_count_q != '0 |-> axi_mem_w_o.user == w_poison_q[0]);

  localparam int unsigned MEM_READS = TRACKERS * 3 / 4;

  logic [ AXI_ID_W:0] rd_live_count;
  logic [NUM_TRK-1:0] rd_live_all;  // indexed by a whole ID
  logic [NUM_TRK-1:0] wr_live_all;

  assign rd_live_all = NUM_TRK'(rd_live_q);
  assign wr_live_all = NUM_TRK'(wr_live_q);

  always_comb begin
    rd_live_count = '0;
    for (int id = 0; id < TRACKERS; id++) begin
      if (rd_live_q[id]) begin
        rd_live_count = rd_live_count + 1'b1;
      end
    end
  end

  // RESET
  // Sampled without disable iff, so that the outputs are checked while the reset is held.
  // The check starts at the second clock of a reset, because a reset that is low from the
  // start of a simulation gives the flops no edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !(axi_trk_rd_ready_o ||
      axi_trk_wr_ready_o ||
      axi_trk_bdone_valid_o || axi_lbuf_rd_valid_o || axi_lbuf_rd_ready_o ||
      axi_lbuf_fill_valid_o || axi_mem_ar_valid_o || axi_mem_aw_valid_o || axi_mem_w_valid_o ||
      axi_mem_r_ready_o || axi_mem_b_ready_o));

  // AXI4 CHANNELS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_mem_ar_valid_o && !mem_axi_ar_ready_i) |=>
      (axi_mem_ar_valid_o && $stable(
      axi_mem_ar_o
  )));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_mem_aw_valid_o && !mem_axi_aw_ready_i) |=>
      (axi_mem_aw_valid_o && $stable(
      axi_mem_aw_o
  )));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_mem_w_valid_o && !mem_axi_w_ready_i) |=>
      (axi_mem_w_valid_o && $stable(
      axi_mem_w_o
  )));

  a_ar_line_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_mem_ar_valid_o |-> ((axi_mem_ar_o.len == AXI_LEN_LINE) &&
                              (axi_mem_ar_o.size == AXI_SIZE_BEAT) &&
                              (axi_mem_ar_o.burst == AXI_BURST_INCR) &&
                              (axi_mem_ar_o.addr[OFFSET_W-1:0] == '0)));

  a_aw_line_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_mem_aw_valid_o |-> ((axi_mem_aw_o.len == AXI_LEN_LINE) &&
                              (axi_mem_aw_o.size == AXI_SIZE_BEAT) &&
                              (axi_mem_aw_o.burst == AXI_BURST_INCR) &&
                              (axi_mem_aw_o.addr[OFFSET_W-1:0] == '0)));

  // ID BOOKKEEPING
  a_read_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_mem_ar_valid_o && mem_axi_ar_ready_i) |-> !rd_live_all[axi_mem_ar_o.id]);

  a_write_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_axi_wr_valid_i && axi_trk_wr_ready_o) |-> !wr_live_all[trk_axi_wr_i.trk]);

  a_ids_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!axi_mem_ar_valid_o || ((AXI_ID_W + 1)'(axi_mem_ar_o.id) < (AXI_ID_W + 1)'(TRACKERS))) &&
      (!axi_mem_aw_valid_o || ((AXI_ID_W + 1)'(axi_mem_aw_o.id) < (AXI_ID_W + 1)'(TRACKERS))));

  a_read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_live_count <= (AXI_ID_W + 1)'(MEM_READS));

  // LINE BUFFER
  a_lbuf_beat_has_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbuf_data_fire |-> desc_valid);

  a_lbuf_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_lbuf_rd_valid_o && !lbuf_axi_rd_ready_i) |=>
      (axi_lbuf_rd_valid_o && $stable(
      axi_lbuf_rd_o
  )));

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_lbuf_fill_valid_o && !lbuf_axi_fill_ready_i) |=>
      (axi_lbuf_fill_valid_o && $stable(
      axi_lbuf_fill_o
  )));

  // STRAY RESPONSES
  a_stray_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_stray || b_stray) |=> axi_err_o.valid &&
      (32'(axi_err_o.extra) + 1 == 32'($past(
      r_stray
  )) + 32'($past(
      b_stray
  ))));

  a_no_event_without_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(r_stray || b_stray) |=> !axi_err_o.valid);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_axi_master lgn_axi_master_chk #(
    .TRACKERS(TRACKERS)
) u_lgn_axi_master_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .axi_trk_rd_ready_o   (axi_trk_rd_ready_o),
    .axi_trk_bdone_valid_o(axi_trk_bdone_valid_o),
    .axi_lbuf_rd_ready_o  (axi_lbuf_rd_ready_o),
    .axi_mem_r_ready_o    (axi_mem_r_ready_o),
    .axi_mem_b_ready_o    (axi_mem_b_ready_o),
    .axi_mem_ar_valid_o   (axi_mem_ar_valid_o),
    .mem_axi_ar_ready_i   (mem_axi_ar_ready_i),
    .axi_mem_ar_o         (axi_mem_ar_o),
    .axi_mem_aw_valid_o   (axi_mem_aw_valid_o),
    .mem_axi_aw_ready_i   (mem_axi_aw_ready_i),
    .axi_mem_aw_o         (axi_mem_aw_o),
    .axi_mem_w_valid_o    (axi_mem_w_valid_o),
    .mem_axi_w_ready_i    (mem_axi_w_ready_i),
    .axi_mem_w_o          (axi_mem_w_o),
    .axi_lbuf_rd_valid_o  (axi_lbuf_rd_valid_o),
    .lbuf_axi_rd_ready_i  (lbuf_axi_rd_ready_i),
    .axi_lbuf_rd_o        (axi_lbuf_rd_o),
    .axi_lbuf_fill_valid_o(axi_lbuf_fill_valid_o),
    .lbuf_axi_fill_ready_i(lbuf_axi_fill_ready_i),
    .axi_lbuf_fill_o      (axi_lbuf_fill_o),
    .trk_axi_wr_valid_i   (trk_axi_wr_valid_i),
    .axi_trk_wr_ready_o   (axi_trk_wr_ready_o),
    .trk_axi_wr_i         (trk_axi_wr_i),
    .rd_live_q            (rd_live_q),
    .wr_live_q            (wr_live_q),
    .lbuf_data_fire       (lbuf_data_fire),
    .desc_valid           (desc_valid),
    .lbuf_axi_rd_i        (lbuf_axi_rd_i),
    .w_fire               (w_fire),
    .r_stray              (r_stray),
    .b_stray              (b_stray),
    .axi_err_o            (axi_err_o)
);
