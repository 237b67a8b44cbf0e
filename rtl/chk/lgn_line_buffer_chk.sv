// Assertions of the line buffer.
module lgn_line_buffer_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic axi_lbuf_fill_valid_i,
    input logic lbuf_axi_fill_ready_o,
    input lgn_fill_beat_t axi_lbuf_fill_i,
    input logic trk_lbuf_rsp_valid_i,
    input lgn_lbuf_rsp_req_t trk_lbuf_rsp_i,
    input logic lbuf_rsp_valid_o,
    input logic rsp_lbuf_ready_i,
    input lgn_slice_rsp_t lbuf_rsp_o,
    input logic lbuf_axi_rd_valid_o,
    input logic axi_lbuf_rd_ready_i,
    input lgn_lbuf_beat_t lbuf_axi_rd_o,
    input logic axi_push,
    input logic axi_ready,
    input logic rsp_push,
    input logic rsp_ready,
    input logic f1_write,
    input logic f2_write,
    input logic f1_skid,
    input logic f2_valid_q,
    input logic ing_lbuf_wr_valid_i,
    input lgn_lbuf_wr_t ing_lbuf_wr_i,
    input logic [BEAT_W-1:0] f1_beat,
    input logic [BEAT_W-1:0] f2_beat,
    input logic da_lbuf_vic_valid_i,
    input lgn_vic_beat_t da_lbuf_vic_i,
    input logic [3:0][BEAT_CODE_W+STRB_CODE_W-1:0] ram_wdata,
    input logic [3:0][BEAT_CODE_W+STRB_CODE_W-1:0] ram_rdata,
    input logic [3:0] read_valid,
    input logic [3:0][1:0] read_bank,
    input logic [3:0][WORDS_PER_BEAT-1:0] read_poison,
    input logic f1_valid,
    input logic f1_did_read,
    input logic f1_fill_bad,
    input logic [BEAT_CODE_W+STRB_CODE_W-1:0] f1_code,
    input logic [3:0] err_ue,
    input logic [3:0] err_ce,
    input lgn_err_evt_t lbuf_err_o,
    input lgn_err_evt_t lbuf_ce_err_o
);
  // POISON
  // A read returns exactly the poisoned or uncorrectable words of its row as poisoned, and
  // every word when the strobes are bad. Rows are decoded here apart from the line
  // buffer's own decoders.
  logic [3:0][WORDS_PER_BEAT:0] row_bad;
  logic [3:0][STRB_W-1:0] row_strb;

  for (genvar bank = 0; bank < 4; bank++) begin : g_row
    for (genvar word = 0; word <= WORDS_PER_BEAT; word++) begin : g_word
      localparam int unsigned LOW = word * DATA_CODE_W;
      localparam int unsigned DW = word < WORDS_PER_BEAT ? WORD_W : STRB_W;
      localparam int unsigned CW = word < WORDS_PER_BEAT ? DATA_CHECK_W : STRB_CHECK_W;
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_ce;
      logic [DW-1:0] unused_data;
      /* verilator lint_on UNUSEDSIGNAL */
      logic poison;
      logic ue;
      lgn_secded_dec #(
          .DATA_W (DW),
          .CHECK_W(CW)
      ) u_dec (
          .code_i  (ram_rdata[bank][LOW+:DW+CW]),
          .data_o  (unused_data),
          .ce_o    (unused_ce),
          .ue_o    (ue),
          .poison_o(poison)
      );
      assign row_bad[bank][word] = ue || poison;
      if (word == WORDS_PER_BEAT) begin : g_strb
        assign row_strb[bank] = STRB_W'(unused_data);
      end
    end
  end

  for (genvar reader = 0; reader < 4; reader++) begin : g_reader
    logic [WORDS_PER_BEAT:0] bad;
    assign bad = row_bad[read_bank[reader]];

    a_read_poison :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_valid[reader] |->
        read_poison[reader] == (bad[WORDS_PER_BEAT] ? '1 : bad[WORDS_PER_BEAT-1:0]));
  end

  // The merged fill beat poisons a word that memory poisoned unless ingress wrote all of
  // it, and a word that ingress wrote into a poisoned stored word.
  logic [WORDS_PER_BEAT-1:0] f1_expect_poison;
  logic [WORDS_PER_BEAT-1:0] f1_code_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORDS_PER_BEAT-1:0] f1_unused_ce;
  logic [WORDS_PER_BEAT-1:0] f1_unused_ue;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] f1_unused_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_f1_word
    lgn_secded_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_dec (
        .code_i  (f1_code[word*DATA_CODE_W+:DATA_CODE_W]),
        .data_o  (f1_unused_data[word]),
        .ce_o    (f1_unused_ce[word]),
        .ue_o    (f1_unused_ue[word]),
        .poison_o(f1_code_poison[word])
    );
  end

  // The request line is read from bank 0 or 1, the beat's own bank
  logic [WORDS_PER_BEAT:0] f1_row_bad;
  logic [STRB_W-1:0] f1_row_strb;

  assign f1_row_bad  = row_bad[{1'b0, f1_beat}];
  assign f1_row_strb = row_strb[{1'b0, f1_beat}];

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] strobes;
      strobes = f1_did_read ? f1_row_strb[word*8+:8] : '0;
      f1_expect_poison[word] = (f1_did_read && f1_row_bad[WORDS_PER_BEAT]) ||
          (strobes != '0 && f1_row_bad[word]) || (strobes != 8'hFF && f1_fill_bad);
    end
  end

  a_fill_merge_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f1_valid |-> f1_code_poison == f1_expect_poison);

  // A victim beat is stored with exactly its poisoned words poisoned, decoded here apart
  // from the line buffer's own encoders.
  logic [NUM_BEATS-1:0][WORDS_PER_BEAT-1:0] vic_stored_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BEATS-1:0][WORDS_PER_BEAT-1:0] unused_ce;
  logic [NUM_BEATS-1:0][WORDS_PER_BEAT-1:0] unused_ue;
  logic [NUM_BEATS-1:0][WORDS_PER_BEAT-1:0][WORD_W-1:0] unused_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar beat = 0; beat < NUM_BEATS; beat++) begin : g_vic_beat
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      lgn_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(DATA_CHECK_W)
      ) u_dec (
          .code_i  (ram_wdata[NUM_BEATS+beat][word*DATA_CODE_W+:DATA_CODE_W]),
          .data_o  (unused_data[beat][word]),
          .ce_o    (unused_ce[beat][word]),
          .ue_o    (unused_ue[beat][word]),
          .poison_o(vic_stored_poison[beat][word])
      );
    end
  end

  a_vic_poison_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      da_lbuf_vic_valid_i |-> vic_stored_poison[da_lbuf_vic_i.beat] == da_lbuf_vic_i.poison);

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

  // ERROR EVENTS
  a_ue_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbuf_err_o.valid == ($past(
      err_ue
  ) != '0) && (!lbuf_err_o.valid || 32'(lbuf_err_o.extra) + 1 == $countones(
      $past(err_ue)
  )));

  a_ce_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lbuf_ce_err_o.valid == ($past(
      err_ce
  ) != '0) && (!lbuf_ce_err_o.valid || 32'(lbuf_ce_err_o.extra) + 1 == $countones(
      $past(err_ce)
  )));

endmodule

bind lgn_line_buffer lgn_line_buffer_chk u_lgn_line_buffer_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_lbuf_fill_valid_i(axi_lbuf_fill_valid_i),
    .lbuf_axi_fill_ready_o(lbuf_axi_fill_ready_o),
    .axi_lbuf_fill_i(axi_lbuf_fill_i),
    .trk_lbuf_rsp_valid_i(trk_lbuf_rsp_valid_i),
    .trk_lbuf_rsp_i(trk_lbuf_rsp_i),
    .lbuf_rsp_valid_o(lbuf_rsp_valid_o),
    .rsp_lbuf_ready_i(rsp_lbuf_ready_i),
    .lbuf_rsp_o(lbuf_rsp_o),
    .lbuf_axi_rd_valid_o(lbuf_axi_rd_valid_o),
    .axi_lbuf_rd_ready_i(axi_lbuf_rd_ready_i),
    .lbuf_axi_rd_o(lbuf_axi_rd_o),
    .axi_push(axi_push),
    .axi_ready(axi_ready),
    .rsp_push(d_valid_q[2]),
    .rsp_ready(rsp_ready),
    .f1_write(f1_write),
    .f2_write(f2_write),
    .f1_skid(f1_skid),
    .f2_valid_q(f2_valid_q),
    .ing_lbuf_wr_valid_i(ing_lbuf_wr_valid_i),
    .ing_lbuf_wr_i(ing_lbuf_wr_i),
    .f1_beat(f1_q.beat),
    .f2_beat(f2_beat_q),
    .da_lbuf_vic_valid_i(da_lbuf_vic_valid_i),
    .da_lbuf_vic_i(da_lbuf_vic_i),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata),
    .read_valid(d_valid_q & d_row_valid_q),
    .read_bank(d_bank_q),
    .read_poison({d_beat[3].poison, d_beat[2].poison, d_beat[1].poison, d_beat[0].poison}),
    .f1_valid(f1_valid_q),
    .f1_did_read(f1_did_read_q),
    .f1_fill_bad(f1_q.poison || f1_q.err),
    .f1_code(f1_code),
    .err_ue(err_ue),
    .err_ce(err_ce),
    .lbuf_err_o(lbuf_err_o),
    .lbuf_ce_err_o(lbuf_ce_err_o)
);
