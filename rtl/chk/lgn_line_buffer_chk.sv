// Assertions of the line buffer.
module lgn_line_buffer_chk
  import lgn_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           axi_lbuf_fill_valid_i,
    input logic                           lbuf_axi_fill_ready_o,
    input lgn_fill_beat_t                 axi_lbuf_fill_i,
    input logic                           trk_lbuf_rsp_valid_i,
    input lgn_lbuf_rsp_req_t              trk_lbuf_rsp_i,
    input logic                           lbuf_rsp_valid_o,
    input logic                           rsp_lbuf_ready_i,
    input lgn_slice_rsp_t                 lbuf_rsp_o,
    input logic                           lbuf_axi_rd_valid_o,
    input logic                           axi_lbuf_rd_ready_i,
    input lgn_lbuf_beat_t                 lbuf_axi_rd_o,
    input logic                           axi_push,
    input logic                           axi_ready,
    input logic                           rsp_push,
    input logic                           rsp_ready,
    input logic                           f1_write,
    input logic                           f2_write,
    input logic                           f1_skid,
    input logic                           f2_valid_q,
    input logic                           ing_lbuf_wr_valid_i,
    input lgn_lbuf_wr_t                   ing_lbuf_wr_i,
    input logic              [BEAT_W-1:0] f1_beat,
    input logic              [BEAT_W-1:0] f2_beat
);
  // REQUESTS
  a_rsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_lbuf_rsp_valid_i |-> trk_lbuf_rsp_i.beats != '0);

  // OUTPUT HANDSHAKES
  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_rsp_valid_o && !rsp_lbuf_ready_i |=> lbuf_rsp_valid_o && $stable(
      lbuf_rsp_o
  ));

  a_axi_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_axi_rd_valid_o && !axi_lbuf_rd_ready_i |=> lbuf_axi_rd_valid_o && $stable(
      lbuf_axi_rd_o
  ));

  a_axi_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_push |-> axi_ready);

  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_ready);

  a_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_rsp_valid_o |-> lbuf_rsp_o.rsp.rtype == RSP_DATA);

  // FILL WRITES
  a_fill_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(f1_write && f2_write));

  a_skid_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_skid |-> !f2_valid_q || f2_write);

  a_ingress_first_f1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f1_write |-> !(ing_lbuf_wr_valid_i && ing_lbuf_wr_i.beat == f1_beat));

  a_ingress_first_f2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_write |-> !(ing_lbuf_wr_valid_i && ing_lbuf_wr_i.beat == f2_beat));

  a_fill_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_lbuf_fill_valid_i && !lbuf_axi_fill_ready_o
      |=> axi_lbuf_fill_valid_i && $stable(
      axi_lbuf_fill_i
  ));

endmodule

bind lgn_line_buffer lgn_line_buffer_chk u_lgn_line_buffer_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .axi_lbuf_fill_valid_i(axi_lbuf_fill_valid_i),
    .lbuf_axi_fill_ready_o(lbuf_axi_fill_ready_o),
    .axi_lbuf_fill_i      (axi_lbuf_fill_i),
    .trk_lbuf_rsp_valid_i (trk_lbuf_rsp_valid_i),
    .trk_lbuf_rsp_i       (trk_lbuf_rsp_i),
    .lbuf_rsp_valid_o     (lbuf_rsp_valid_o),
    .rsp_lbuf_ready_i     (rsp_lbuf_ready_i),
    .lbuf_rsp_o           (lbuf_rsp_o),
    .lbuf_axi_rd_valid_o  (lbuf_axi_rd_valid_o),
    .axi_lbuf_rd_ready_i  (axi_lbuf_rd_ready_i),
    .lbuf_axi_rd_o        (lbuf_axi_rd_o),
    .axi_push             (axi_push),
    .axi_ready            (axi_ready),
    .rsp_push             (d_valid_q[2]),
    .rsp_ready            (rsp_ready),
    .f1_write             (f1_write),
    .f2_write             (f2_write),
    .f1_skid              (f1_skid),
    .f2_valid_q           (f2_valid_q),
    .ing_lbuf_wr_valid_i  (ing_lbuf_wr_valid_i),
    .ing_lbuf_wr_i        (ing_lbuf_wr_i),
    .f1_beat              (f1_q.beat),
    .f2_beat              (f2_beat_q)
);
