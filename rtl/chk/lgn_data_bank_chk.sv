// Assertions of one data array bank.
module lgn_data_bank_chk
  import lgn_pkg::*;
#(
    parameter int unsigned ROW_W = 14
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            array_bank_push_i,
    input logic                            queue_ready,
    input logic                            array_bank_wdata_valid_i,
    input logic                            wdata_ready,
    input logic                            hit_push,
    input logic                            hit_ready,
    input logic                            vic_push,
    input logic                            vic_ready,
    input logic                            err_ue,
    input logic                            err_ce,
    input logic                            c_read,
    input logic                            issue,
    input logic                            c_port,
    input logic                            c_valid,
    input lgn_da_op_e                      head_op,
    input logic       [         ROW_W-1:0] head_row,
    input logic                            r_read,
    input logic       [         ROW_W-1:0] r_row,
    input logic                            b_read,
    input logic       [         ROW_W-1:0] b_row,
    input logic                            ram_req,
    input logic                            ram_we,
    input logic       [   BEAT_CODE_W-1:0] ram_wdata,
    input logic       [WORDS_PER_BEAT-1:0] b_bad,
    input logic                            hit_in_poison,
    input logic       [WORDS_PER_BEAT-1:0] vic_in_poison,
    input logic                            fill_write,
    input logic       [WORDS_PER_BEAT-1:0] fill_poison,
    input logic                            merge_write,
    input logic                            merge_is_write,
    input logic       [WORDS_PER_BEAT-1:0] merge_bad,
    input logic       [        STRB_W-1:0] merge_strb,
    input logic       [WORDS_PER_BEAT-1:0] merge_poison,
    input logic       [WORDS_PER_BEAT-1:0] merge_ue
);
  // POISON
  // Written words are decoded here, apart from the bank's own encoders.
  logic [WORDS_PER_BEAT-1:0] write_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORDS_PER_BEAT-1:0] unused_ce;
  logic [WORDS_PER_BEAT-1:0] write_ue;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] unused_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_dec
    lgn_secded_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_dec (
        .code_i  (ram_wdata[word*DATA_CODE_W+:DATA_CODE_W]),
        .data_o  (unused_data[word]),
        .ce_o    (unused_ce[word]),
        .ue_o    (write_ue[word]),
        .poison_o(write_poison[word])
    );
  end

  // A bad word stays poisoned unless a clean write covers all eight of its bytes, and a
  // poisoned write poisons every word it touches. A correction rewrites an uncorrectable
  // word as it was stored, so it still decodes as uncorrectable.
  logic [WORDS_PER_BEAT-1:0] merge_keep_poison;

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] strobes;
      strobes = merge_is_write ? merge_strb[word*8+:8] : '0;
      merge_keep_poison[word] = merge_is_write ? (merge_bad[word] && strobes != 8'hFF) ||
          (merge_poison[word] && strobes != '0) : merge_bad[word] && !merge_ue[word];
    end
  end

  a_hit_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_push && b_bad != '0 |-> hit_in_poison);

  a_vic_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_push |-> vic_in_poison == b_bad);

  // A fill stores exactly the words that the line buffer returned poisoned.
  a_fill_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write |-> write_poison == fill_poison && write_ue == '0);

  a_merge_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_write |-> write_poison == merge_keep_poison);

  a_correction_keeps_ue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_write && !merge_is_write |-> (write_ue & merge_ue) == merge_ue);

  // QUEUES NEVER OVERFLOW
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_bank_push_i |-> queue_ready);

  a_wdata_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_bank_wdata_valid_i |-> wdata_ready);

  a_hit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_push |-> hit_ready);

  a_vic_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_push |-> vic_ready);

  // ERRORS
  a_err_one_per_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(err_ue && err_ce));

  a_err_from_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_ue || err_ce |-> c_read);

  // PORT AND HAZARDS
  a_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && c_port));

  a_fill_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && head_op == DA_WR_FILL |->
      !(r_read && r_row == head_row) && !(b_read && b_row == head_row));

  a_merge_in_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_port |-> c_valid);

  a_write_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we |-> ram_req);

  a_ram_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({ram_req, ram_we}));

endmodule

bind lgn_data_bank lgn_data_bank_chk #(
    .ROW_W(ROW_W)
) u_lgn_data_bank_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .array_bank_push_i       (array_bank_push_i),
    .queue_ready             (queue_ready),
    .array_bank_wdata_valid_i(array_bank_wdata_valid_i),
    .wdata_ready             (wdata_ready),
    .hit_push                (hit_push),
    .hit_ready               (hit_ready),
    .vic_push                (vic_push),
    .vic_ready               (vic_ready),
    .err_ue                  (bank_array_err_ue_o),
    .err_ce                  (bank_array_err_ce_o),
    .c_read                  (c_valid_q && c_q.op != DA_WR_FILL),
    .issue                   (issue),
    .c_port                  (c_port),
    .c_valid                 (c_valid_q),
    .head_op                 (head.op),
    .head_row                (head.row),
    .r_read                  (r_read),
    .r_row                   (r_q.row),
    .b_read                  (b_read),
    .b_row                   (b_q.row),
    .ram_req                 (ram_req),
    .ram_we                  (ram_we),
    .ram_wdata               (ram_wdata),
    .b_bad                   (b_ue | b_poison),
    .hit_in_poison           (hit_in_poison),
    .vic_in_poison           (vic_in.poison),
    .fill_write              (issue && head.op == DA_WR_FILL),
    .fill_poison             (wdata_head.poison),
    .merge_write             (c_port),
    .merge_is_write          (c_q.op == DA_WR_HIT),
    .merge_bad               (c_bad_q),
    .merge_strb              (wdata_head.strb),
    .merge_poison            (wdata_head.poison),
    .merge_ue                (c_ue_q)
);
