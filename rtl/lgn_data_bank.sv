// One data array bank: in-order queue, SRAM, SECDED correction and read-modify-write.
module lgn_data_bank
  import lgn_pkg::*;
#(
    parameter int unsigned WAYS = NUM_WAYS,
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned BANK = 0,
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned WDATA_DEPTH = 2,
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned ROW_W = SET_BITS - 1 + WAY_BITS,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned WDATA_COUNT_W = $clog2(WDATA_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // QUEUE
    input  logic                           array_bank_push_i,
    input  lgn_da_op_e                     array_bank_op_i,
    input  logic       [        ROW_W-1:0] array_bank_row_i,
    input  logic       [        TRK_W-1:0] array_bank_trk_i,
    output logic       [QUEUE_COUNT_W-1:0] bank_array_free_o,
    output logic       [QUEUE_COUNT_W-1:0] bank_array_free_next_o,

    // WRITE DATA
    input  logic                               array_bank_wdata_valid_i,
    input  lgn_lbuf_beat_t                     array_bank_wdata_i,
    output logic           [WDATA_COUNT_W-1:0] bank_array_wdata_count_o,

    // READ HIT BEATS
    output logic              bank_array_hit_valid_o,
    output logic [DATA_W-1:0] bank_array_hit_data_o,
    output logic              bank_array_hit_poison_o,
    input  logic              array_bank_hit_pop_i,

    // VICTIM BEATS
    output logic          bank_array_vic_valid_o,
    output lgn_vic_beat_t bank_array_vic_o,
    input  logic          array_bank_vic_pop_i,

    // ERRORS
    output logic                  bank_array_err_ue_o,
    output logic                  bank_array_err_ce_o,
    output logic [ERR_INFO_W-1:0] bank_array_err_info_o,

    // COMPLETION
    output logic         bank_array_done_valid_o,
    output lgn_da_done_t bank_array_done_o,
    output logic         bank_array_scrub_done_o
);
  localparam int unsigned DEPTH = (SETS / 2) * WAYS;
  localparam int unsigned RAM_ID = 2 * 16 + BANK;  // fault-injection numbering
  localparam logic [BEAT_W-1:0] BEAT = BEAT_W'(BANK / 2);
  localparam logic SET_LOW = 1'(BANK % 2);
  localparam int unsigned HIT_DEPTH = 4;
  localparam int unsigned VIC_DEPTH = 3;
  localparam int unsigned HIT_W = DATA_W + 1;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);
  localparam logic [DATA_CHECK_W-1:0] STICKY = DATA_CHECK_W'(lgn_ecc_pkg::SECDED_STICKY);

  typedef struct packed {
    lgn_da_op_e op;
    logic [ROW_W-1:0] row;
    logic [TRK_W-1:0] trk;
  } entry_t;

  // Ready of every internal queue, watched by the bound checker because issue credits
  // guarantee room
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic wdata_ready;
  logic hit_ready;
  logic vic_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // QUEUE
  entry_t queue_in;
  entry_t head;
  logic head_valid;
  logic issue;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  // WRITE DATA
  lgn_lbuf_beat_t wdata_head;
  logic wdata_valid;
  logic wdata_pop;

  // SRAM
  logic ram_req;
  logic ram_we;
  logic [ROW_W-1:0] ram_addr;
  logic [BEAT_CODE_W-1:0] ram_wdata;
  logic ram_req_q;
  logic ram_we_q;
  logic [ROW_W-1:0] ram_addr_q;
  logic [BEAT_CODE_W-1:0] ram_wdata_q;
  logic [BEAT_CODE_W-1:0] ram_rdata;
  logic [BEAT_CODE_W-1:0] fill_code;
  logic [BEAT_CODE_W-1:0] write_code;

  // STAGE R
  logic r_valid_q;
  entry_t r_q;
  logic r_read;
  logic w_fix_q;  // correction of ram_addr_q is being written

  // STAGE B
  logic b_valid_q;
  entry_t b_q;
  logic b_read;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] b_data;
  logic [WORDS_PER_BEAT-1:0] b_ce;
  logic [WORDS_PER_BEAT-1:0] b_ue;
  logic [WORDS_PER_BEAT-1:0] b_poison;
  logic b_suppress;
  logic [WORD_SEL_W-1:0] b_err_word;

  // STAGE C
  logic c_valid_q;
  entry_t c_q;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] c_data_q;
  logic [WORDS_PER_BEAT-1:0] c_bad_q;  // uncorrectable or poisoned word
  logic [WORDS_PER_BEAT-1:0] c_ue_q;
  logic [BEAT_CODE_W-1:0] merge_code;
  logic c_fix_q;
  logic c_write_q;
  logic c_log_ce_q;
  logic c_log_ue_q;
  logic [WORD_SEL_W-1:0] c_err_word_q;
  logic c_port;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] c_word;
  logic [WORDS_PER_BEAT-1:0] c_word_poison;

  // OUTPUT QUEUES
  logic [$clog2(HIT_DEPTH + 1)-1:0] hit_count;
  logic [$clog2(VIC_DEPTH + 1)-1:0] vic_count;
  logic hit_push;
  logic vic_push;
  lgn_vic_beat_t vic_in;
  logic [HIT_W-1:0] hit_out;
  logic hit_in_poison;

  // QUEUE
  assign queue_in.op  = array_bank_op_i;
  assign queue_in.row = array_bank_row_i;
  assign queue_in.trk = array_bank_trk_i;

  lgn_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (array_bank_push_i),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(head_valid),
      .out_ready_i(issue),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  assign bank_array_free_o = QUEUE_COUNT_W'(QUEUE_DEPTH) - queue_count;
  assign bank_array_free_next_o = bank_array_free_o - QUEUE_COUNT_W'(array_bank_push_i) +
      QUEUE_COUNT_W'(issue);

  lgn_fifo #(
      .WIDTH($bits(lgn_lbuf_beat_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (array_bank_wdata_valid_i),
      .in_ready_o (wdata_ready),
      .in_data_i  (array_bank_wdata_i),
      .out_valid_o(wdata_valid),
      .out_ready_i(wdata_pop),
      .out_data_o (wdata_head),
      .count_o    (bank_array_wdata_count_o)
  );

  // ISSUE
  // The macro pins are driven from the R registers, so an op issued in one cycle reads or
  // writes the array in the next. A correction or merge write leaving C takes the R
  // registers in place of an issue. A merge read in R or B holds issue so that nothing
  // younger reads the row before the merged beat is written. A fill waits while a read of
  // its row is in R or B, because that read may still rewrite the row.
  assign c_port = c_write_q;  // cleared whenever C empties
  assign r_read = r_valid_q && r_q.op != DA_WR_FILL;
  assign b_read = b_valid_q && b_q.op != DA_WR_FILL;

  always_comb begin
    logic merge_ahead;
    logic [1:0] hits_ahead;
    logic [1:0] victims_ahead;
    merge_ahead = (r_valid_q && r_q.op == DA_WR_HIT) || (b_valid_q && b_q.op == DA_WR_HIT);
    hits_ahead = 2'(r_valid_q && r_q.op == DA_RD_HIT) + 2'(b_valid_q && b_q.op == DA_RD_HIT);
    victims_ahead = 2'(r_valid_q && r_q.op == DA_RD_VICTIM) +
        2'(b_valid_q && b_q.op == DA_RD_VICTIM);
    issue = 1'b0;
    if (head_valid && !c_port && !merge_ahead) begin
      unique case (head.op)
        DA_RD_HIT: issue = 32'(hit_count) + 32'(hits_ahead) < HIT_DEPTH;
        DA_RD_VICTIM: issue = 32'(vic_count) + 32'(victims_ahead) < VIC_DEPTH;
        DA_RD_SCRUB: issue = 1'b1;
        DA_WR_HIT: issue = wdata_valid;
        DA_WR_FILL:
        issue = wdata_valid && !(r_read && r_q.row == head.row) && !(b_read && b_q.row == head.row);
        default: issue = 1'b0;
      endcase
    end
  end

  // FILL ENCODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_fill_enc
    lgn_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_enc (
        .data_i  (wdata_head.data[word*WORD_W+:WORD_W]),
        .poison_i(wdata_head.poison[word]),
        .code_o  (fill_code[word*DATA_CODE_W+:DATA_CODE_W])
    );
  end

  // SRAM
  assign ram_req   = issue || c_port;
  assign ram_we    = c_port || (issue && head.op == DA_WR_FILL);
  assign ram_addr  = c_port ? c_q.row : head.row;
  assign ram_wdata = c_port ? write_code : fill_code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      w_fix_q   <= 1'b0;
    end else if (ram_req || ram_req_q) begin
      ram_req_q <= ram_req;
      w_fix_q   <= c_port && c_fix_q;
    end
  end

  // Write enable, address and data load on their sources' valid flags rather than on
  // issue, which keeps the wide issue fan-out off these registers. ram_req_q qualifies
  // them. The write enable is kept off the reset because it drives every macro of the
  // bank, and the library's only resettable flop is too weak for that load.
  always_ff @(posedge clk_i) begin
    if (c_port || head_valid) begin
      ram_we_q   <= ram_we;
      ram_addr_q <= ram_addr;
    end
    if (c_port || wdata_valid) begin
      ram_wdata_q <= ram_wdata;
    end
  end

  lgn_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (BEAT_CODE_W),
      .RAM_ID(RAM_ID)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // STAGE R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (issue || r_valid_q) begin
      r_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_valid) begin
      r_q <= head;
    end
  end

  // STAGE B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (r_valid_q || b_valid_q) begin
      b_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      b_q <= r_q;
    end
  end

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_dec
    lgn_secded_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_dec (
        .code_i  (ram_rdata[word*DATA_CODE_W+:DATA_CODE_W]),
        .data_o  (b_data[word]),
        .ce_o    (b_ce[word]),
        .ue_o    (b_ue[word]),
        .poison_o(b_poison[word])
    );
  end

  // A read of the row that C is correcting, or that the R registers are writing back, saw
  // the same errors before the correction landed. It does not log or correct a
  // correctable word again, but it logs an uncorrectable word, as every read does.
  assign b_suppress = (c_valid_q && c_fix_q && c_q.row == b_q.row) ||
      (w_fix_q && ram_addr_q == b_q.row);

  // Lowest uncorrectable word, else lowest correctable word
  always_comb begin
    b_err_word = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (b_ce[word]) b_err_word = WORD_SEL_W'(word);
    end
    if (|b_ue) begin
      for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
        if (b_ue[word]) b_err_word = WORD_SEL_W'(word);
      end
    end
  end

  assign hit_push = b_valid_q && b_q.op == DA_RD_HIT;
  assign hit_in_poison = |(b_ue | b_poison);
  assign vic_push = b_valid_q && b_q.op == DA_RD_VICTIM;

  always_comb begin
    vic_in        = '0;
    vic_in.trk    = b_q.trk;
    vic_in.beat   = BEAT;
    vic_in.data   = b_data;
    vic_in.poison = b_ue | b_poison;
  end

  lgn_fifo #(
      .WIDTH(HIT_W),
      .DEPTH(HIT_DEPTH)
  ) u_hit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hit_push),
      .in_ready_o (hit_ready),
      .in_data_i  ({hit_in_poison, b_data}),
      .out_valid_o(bank_array_hit_valid_o),
      .out_ready_i(array_bank_hit_pop_i),
      .out_data_o (hit_out),
      .count_o    (hit_count)
  );

  assign bank_array_hit_data_o   = hit_out[DATA_W-1:0];
  assign bank_array_hit_poison_o = hit_out[DATA_W];

  lgn_fifo #(
      .WIDTH($bits(lgn_vic_beat_t)),
      .DEPTH(VIC_DEPTH)
  ) u_vic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vic_push),
      .in_ready_o (vic_ready),
      .in_data_i  (vic_in),
      .out_valid_o(bank_array_vic_valid_o),
      .out_ready_i(array_bank_vic_pop_i),
      .out_data_o (bank_array_vic_o),
      .count_o    (vic_count)
  );

  // STAGE C
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_fix_q    <= 1'b0;
      c_write_q  <= 1'b0;
      c_log_ce_q <= 1'b0;
      c_log_ue_q <= 1'b0;
    end else if (b_valid_q || c_valid_q) begin
      c_fix_q    <= b_read && b_q.op != DA_WR_HIT && |(b_ce | b_ue) && !b_suppress;
      c_write_q  <= b_read && (b_q.op == DA_WR_HIT || (|(b_ce | b_ue) && !b_suppress));
      c_log_ce_q <= b_read && |b_ce && !(|b_ue) && !b_suppress;
      c_log_ue_q <= b_read && |b_ue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_q          <= b_q;
      c_data_q     <= b_data;
      c_bad_q      <= b_ue | b_poison;
      c_ue_q       <= b_ue;
      c_err_word_q <= b_err_word;
    end
  end

  // Merge keeps an uncorrectable word poisoned unless all eight of its bytes are written.
  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] strobes;
      strobes = wdata_head.strb[word*8+:8];
      c_word[word] = c_data_q[word];
      c_word_poison[word] = c_bad_q[word] && !c_ue_q[word];
      if (c_q.op == DA_WR_HIT) begin
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          if (strobes[byte_index]) begin
            c_word[word][byte_index*8+:8] = wdata_head.data[word*WORD_W+byte_index*8+:8];
          end
        end
        c_word_poison[word] = (c_bad_q[word] && !(&strobes)) ||
            (wdata_head.poison[word] && |strobes);
      end
    end
  end

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_write_enc
    lgn_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_enc (
        .data_i  (c_word[word]),
        .poison_i(c_word_poison[word]),
        .code_o  (merge_code[word*DATA_CODE_W+:DATA_CODE_W])
    );

    // A correction rewrites an uncorrectable word with the sticky check pattern. Every later
    // read still logs it, and one more flip cannot turn it into a correctable word.
    assign write_code[word*DATA_CODE_W+:DATA_CODE_W] = merge_code[word*DATA_CODE_W+:DATA_CODE_W] ^
        {(c_q.op != DA_WR_HIT && c_ue_q[word]) ? STICKY : DATA_CHECK_W'(0), {WORD_W{1'b0}}};
  end

  assign wdata_pop = (issue && head.op == DA_WR_FILL) || (c_valid_q && c_q.op == DA_WR_HIT);

  // ERRORS
  // The event leaves with the read in C. Nothing holds it, so reads never wait for it.
  assign bank_array_err_ue_o = c_valid_q && c_log_ue_q;
  assign bank_array_err_ce_o = c_valid_q && c_log_ce_q;
  assign bank_array_err_info_o = ERR_INFO_W'({
    c_q.row[ROW_W-1:WAY_BITS], SET_LOW, 1'b0, c_err_word_q, BEAT, WAY_W'(c_q.row[WAY_BITS-1:0])
  });

  // COMPLETION
  assign bank_array_done_valid_o = c_valid_q && c_q.op != DA_RD_SCRUB;
  assign bank_array_scrub_done_o = c_valid_q && c_q.op == DA_RD_SCRUB;

  always_comb begin
    bank_array_done_o      = '0;
    bank_array_done_o.op   = c_q.op;
    bank_array_done_o.trk  = c_q.trk;
    bank_array_done_o.beat = BEAT;
  end

endmodule
