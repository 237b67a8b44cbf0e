// Assertions on the sources of the slice response queues.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_resp_ctrl_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic           lbuf_rsp_valid_i,
    input logic           rsp_lbuf_ready_o,
    input lgn_slice_rsp_t lbuf_rsp_i,
    input logic           trk_rsp_valid_i,
    input logic           rsp_trk_ready_o,
    input lgn_slice_rsp_t trk_rsp_i,
    input logic           ing_rsp_valid_i,
    input logic           rsp_ing_ready_o,
    input lgn_slice_rsp_t ing_rsp_i,

    // INTERNAL STATE
    input logic           hold_valid_q,
    input lgn_slice_rsp_t hold_q
);

  // SOURCE HANDSHAKES
  a_lbuf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_rsp_valid_i && !rsp_lbuf_ready_o |=> lbuf_rsp_valid_i && $stable(
      lbuf_rsp_i
  ));

  a_trk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rsp_valid_i && !rsp_trk_ready_o |=> trk_rsp_valid_i && $stable(
      trk_rsp_i
  ));

  a_ing_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_rsp_valid_i && !rsp_ing_ready_o |=> ing_rsp_valid_i && $stable(
      ing_rsp_i
  ));

  // The second beat of a held line buffer response belongs to the same port.
  a_lbuf_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q && lbuf_rsp_valid_i |-> lbuf_rsp_i.rsp.last && lbuf_rsp_i.port == hold_q.port);

  a_trk_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_rsp_valid_i |-> trk_rsp_i.rsp.last);

  a_ing_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_rsp_valid_i |-> ing_rsp_i.rsp.last);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice_resp_ctrl lgn_slice_resp_ctrl_chk u_lgn_slice_resp_ctrl_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lbuf_rsp_valid_i(lbuf_rsp_valid_i),
    .rsp_lbuf_ready_o(rsp_lbuf_ready_o),
    .lbuf_rsp_i      (lbuf_rsp_i),
    .trk_rsp_valid_i (trk_rsp_valid_i),
    .rsp_trk_ready_o (rsp_trk_ready_o),
    .trk_rsp_i       (trk_rsp_i),
    .ing_rsp_valid_i (ing_rsp_valid_i),
    .rsp_ing_ready_o (rsp_ing_ready_o),
    .ing_rsp_i       (ing_rsp_i),
    .hold_valid_q    (hold_valid_q),
    .hold_q          (hold_q)
);
