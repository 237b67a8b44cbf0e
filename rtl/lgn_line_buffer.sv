// Line buffer: request and victim lines per tracker in banked one-read-one-write RAMs.
module lgn_line_buffer
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // INGRESS
    input logic                     ing_lbuf_alloc_valid_i,
    input logic         [TRK_W-1:0] ing_lbuf_alloc_trk_i,
    input logic                     ing_lbuf_wr_valid_i,
    input lgn_lbuf_wr_t             ing_lbuf_wr_i,

    // MEMORY FILL
    input  logic           axi_lbuf_fill_valid_i,
    output logic           lbuf_axi_fill_ready_o,
    input  lgn_fill_beat_t axi_lbuf_fill_i,
    output logic           lbuf_trk_fill_done_valid_o,
    output lgn_mem_done_t  lbuf_trk_fill_done_o,

    // VICTIM CAPTURE
    input  logic                      da_lbuf_vic_valid_i,
    input  lgn_vic_beat_t             da_lbuf_vic_i,
    output logic                      lbuf_trk_vic_done_valid_o,
    output logic          [TRK_W-1:0] lbuf_trk_vic_done_trk_o,

    // DATA ARRAY READS
    input  logic           da_lbuf_rd_valid_i,
    output logic           lbuf_da_rd_ready_o,
    input  lgn_lbuf_rd_t   da_lbuf_rd_i,
    output logic           lbuf_da_rd_valid_o,
    output lgn_lbuf_beat_t lbuf_da_rd_o,

    // MEMORY WRITE READS
    input  logic           axi_lbuf_rd_valid_i,
    output logic           lbuf_axi_rd_ready_o,
    input  lgn_lbuf_rd_t   axi_lbuf_rd_i,
    output logic           lbuf_axi_rd_valid_o,
    input  logic           axi_lbuf_rd_ready_i,
    output lgn_lbuf_beat_t lbuf_axi_rd_o,

    // RESPONSES
    input  logic                          trk_lbuf_rsp_valid_i,
    output logic                          lbuf_trk_rsp_ready_o,
    input  lgn_lbuf_rsp_req_t             trk_lbuf_rsp_i,
    output logic                          lbuf_rsp_valid_o,
    input  logic                          rsp_lbuf_ready_i,
    output lgn_slice_rsp_t                lbuf_rsp_o,
    output logic                          lbuf_trk_rsp_done_valid_o,
    output logic              [TRK_W-1:0] lbuf_trk_rsp_done_trk_o,
    output lgn_err_evt_t                  lbuf_err_o,                 // uncorrectable events
    output lgn_err_evt_t                  lbuf_ce_err_o               // correctable events
);

  // SIZE LIMITS
  if (size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS));
  end

  localparam int unsigned IDX_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned NUM_LB_BANKS = 4;  // request beat 0 and 1, victim beat 0 and 1
  localparam int unsigned LB_BANK_W = 2;
  localparam int unsigned ROW_CODE_W = BEAT_CODE_W + STRB_CODE_W;
  localparam int unsigned NUM_READERS = 4;
  localparam int unsigned READER_DA = 0;
  localparam int unsigned READER_AXI = 1;
  localparam int unsigned READER_RSP = 2;
  localparam int unsigned READER_FILL = 3;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WORD_SEL_W = 3;  // word 4 is the strobe word

  typedef struct packed {
    lgn_slice_rsp_t   rsp;
    logic [TRK_W-1:0] trk;
  } rsp_entry_t;

  // LINE STATE
  logic [TRACKERS-1:0][NUM_BEATS-1:0] written_q;  // beat written by ingress
  logic [TRACKERS-1:0][NUM_BEATS-1:0] filled_q;  // beat merged from memory
  logic [TRACKERS-1:0][NUM_BEATS-1:0] victim_q;  // victim beat captured
  logic [TRACKERS-1:0][NUM_BEATS-1:0] fill_seen_q;  // fill beats since the last fill done
  logic [TRACKERS-1:0] fill_err_q;

  // RAM PORTS
  logic [NUM_LB_BANKS-1:0] ram_re;
  logic [NUM_LB_BANKS-1:0][TRK_W-1:0] ram_raddr;
  logic [NUM_LB_BANKS-1:0][ROW_CODE_W-1:0] ram_rdata;
  logic [NUM_LB_BANKS-1:0] ram_we;
  logic [NUM_LB_BANKS-1:0][TRK_W-1:0] ram_waddr;
  logic [NUM_LB_BANKS-1:0][ROW_CODE_W-1:0] ram_wdata;

  // DECODED BANK OUTPUTS
  logic [NUM_LB_BANKS-1:0][WORDS_PER_BEAT-1:0][WORD_W-1:0] dec_data;
  logic [NUM_LB_BANKS-1:0][WORDS_PER_BEAT-1:0] dec_word_ce;
  logic [NUM_LB_BANKS-1:0][WORDS_PER_BEAT-1:0] dec_word_ue;
  logic [NUM_LB_BANKS-1:0][WORDS_PER_BEAT-1:0] dec_word_poison;
  logic [NUM_LB_BANKS-1:0][STRB_W-1:0] dec_strb;
  logic [NUM_LB_BANKS-1:0] dec_strb_ce;
  logic [NUM_LB_BANKS-1:0] dec_strb_ue;
  logic [NUM_LB_BANKS-1:0] dec_strb_poison;

  // READERS
  logic [NUM_READERS-1:0] reader_req;
  logic [NUM_READERS-1:0][LB_BANK_W-1:0] reader_bank;
  logic [NUM_READERS-1:0][TRK_W-1:0] reader_row;
  logic [NUM_READERS-1:0] reader_gnt;
  logic [NUM_LB_BANKS-1:0][NUM_READERS-1:0] bank_req;
  logic [NUM_LB_BANKS-1:0][NUM_READERS-1:0] bank_gnt;
  logic [NUM_LB_BANKS-1:0][LB_BANK_W-1:0] bank_gnt_idx;
  logic [NUM_LB_BANKS-1:0] bank_gnt_valid;
  logic [NUM_READERS-1:0] d_valid_q;
  logic [NUM_READERS-1:0][LB_BANK_W-1:0] d_bank_q;
  logic [NUM_READERS-1:0][TRK_W-1:0] d_row_q;
  logic [NUM_READERS-1:0] d_row_valid_q;
  lgn_lbuf_beat_t [NUM_READERS-1:0] d_beat;
  logic [NUM_READERS-1:0] d_ce;
  logic [NUM_READERS-1:0] d_ue;

  // MEMORY WRITE READ QUEUE
  logic axi_push;
  logic [OUT_COUNT_W-1:0] axi_count;

  // RESPONSE SEQUENCER
  lgn_lbuf_rsp_req_t rsp_q;
  logic rsp_active_q;
  logic rsp_first_sent_q;
  logic [BEAT_W-1:0] rsp_beat;
  logic rsp_last;
  logic rsp_d_last_q;
  logic [TRK_W-1:0] rsp_d_trk_q;
  logic [PORT_W-1:0] rsp_d_port_q;
  logic [RID_W-1:0] rsp_d_rid_q;
  rsp_entry_t rsp_in;
  rsp_entry_t rsp_out;
  logic [OUT_COUNT_W-1:0] rsp_count;

  // FILL PIPELINE
  logic f0_valid_q;
  lgn_fill_beat_t f0_q;
  logic f0_needs_read;
  logic f0_advance;
  logic f1_valid_q;
  lgn_fill_beat_t f1_q;
  logic f1_did_read_q;
  logic f1_write;
  logic f1_skid;
  logic [ROW_CODE_W-1:0] f1_code;
  logic [LB_BANK_W-1:0] f1_bank;
  logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] fill_merged;
  logic [WORDS_PER_BEAT-1:0] fill_merged_poison;
  logic [STRB_W-1:0] fill_strobes;
  logic f2_valid_q;
  logic [ROW_CODE_W-1:0] f2_code_q;
  logic [TRK_W-1:0] f2_trk_q;
  logic [BEAT_W-1:0] f2_beat_q;
  logic f2_err_q;
  logic f2_write;
  logic f2_free_next;
  logic fill_wr_valid;
  logic [TRK_W-1:0] fill_wr_trk;
  logic [BEAT_W-1:0] fill_wr_beat;
  logic fill_wr_err;

  // WRITE CODES
  logic [ROW_CODE_W-1:0] ing_code;
  logic [ROW_CODE_W-1:0] vic_code;

  // DONE EVENTS
  logic fill_done;
  logic vic_done;
  logic fill_done_valid_q;
  lgn_mem_done_t fill_done_q;
  logic vic_done_valid_q;
  logic [TRK_W-1:0] vic_done_trk_q;

  // ERROR EVENTS
  logic [NUM_READERS-1:0] err_ue;
  logic [NUM_READERS-1:0] err_ce;
  logic [NUM_READERS-1:0][ERR_INFO_W-1:0] err_info;
  logic [NUM_READERS-1:0][WORD_SEL_W-1:0] d_err_word;

  // Ready of the output queues, watched by the bound checker because credits guarantee room
  /* verilator lint_off UNUSEDSIGNAL */
  logic axi_ready;
  logic rsp_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LB_BANK_W-1:0] bank_of(input lgn_lb_kind_e src,
                                                   input logic [BEAT_W-1:0] beat);
    return {src == LB_VIC, beat};
  endfunction

  // WRITE ENCODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_write_enc
    lgn_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_ing_enc (
        .data_i  (ing_lbuf_wr_i.data[word*WORD_W+:WORD_W]),
        .poison_i(ing_lbuf_wr_i.poison && |ing_lbuf_wr_i.strb[word*8+:8]),
        .code_o  (ing_code[word*DATA_CODE_W+:DATA_CODE_W])
    );

    lgn_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_vic_enc (
        .data_i  (da_lbuf_vic_i.data[word*WORD_W+:WORD_W]),
        .poison_i(da_lbuf_vic_i.poison[word]),
        .code_o  (vic_code[word*DATA_CODE_W+:DATA_CODE_W])
    );
  end

  lgn_secded_enc #(
      .DATA_W (STRB_W),
      .CHECK_W(STRB_CHECK_W)
  ) u_ing_strb_enc (
      .data_i  (ing_lbuf_wr_i.strb),
      .poison_i(1'b0),
      .code_o  (ing_code[BEAT_CODE_W+:STRB_CODE_W])
  );

  lgn_secded_enc #(
      .DATA_W (STRB_W),
      .CHECK_W(STRB_CHECK_W)
  ) u_vic_strb_enc (
      .data_i  ({STRB_W{1'b1}}),
      .poison_i(1'b0),
      .code_o  (vic_code[BEAT_CODE_W+:STRB_CODE_W])
  );

  // WRITE PORTS
  // Ingress has no ready and always owns its request bank. Fill writes take what is left.
  always_comb begin
    for (int bank = 0; bank < NUM_LB_BANKS; bank++) begin
      ram_we[bank]    = 1'b0;
      ram_waddr[bank] = '0;
      ram_wdata[bank] = '0;
    end
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      if (ing_lbuf_wr_valid_i && int'(ing_lbuf_wr_i.beat) == beat) begin
        ram_we[beat]    = 1'b1;
        ram_waddr[beat] = ing_lbuf_wr_i.trk;
        ram_wdata[beat] = ing_code;
      end else if (f2_write && int'(f2_beat_q) == beat) begin
        ram_we[beat]    = 1'b1;
        ram_waddr[beat] = f2_trk_q;
        ram_wdata[beat] = f2_code_q;
      end else if (f1_write && int'(f1_q.beat) == beat) begin
        ram_we[beat]    = 1'b1;
        ram_waddr[beat] = f1_q.trk;
        ram_wdata[beat] = f1_code;
      end
      if (da_lbuf_vic_valid_i && int'(da_lbuf_vic_i.beat) == beat) begin
        ram_we[NUM_BEATS+beat]    = 1'b1;
        ram_waddr[NUM_BEATS+beat] = da_lbuf_vic_i.trk;
        ram_wdata[NUM_BEATS+beat] = vic_code;
      end
    end
  end

  // RAMS AND DECODE
  for (genvar bank = 0; bank < NUM_LB_BANKS; bank++) begin : g_bank
    lgn_ram_1r1w #(
        .DEPTH (TRACKERS),
        .WIDTH (ROW_CODE_W),
        .RAM_ID(3 * 16 + bank)  // fault-injection numbering
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re[bank]),
        .raddr_i(IDX_W'(ram_raddr[bank])),
        .rdata_o(ram_rdata[bank]),
        .we_i   (ram_we[bank]),
        .waddr_i(IDX_W'(ram_waddr[bank])),
        .wdata_i(ram_wdata[bank])
    );

    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      lgn_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(DATA_CHECK_W)
      ) u_dec (
          .code_i  (ram_rdata[bank][word*DATA_CODE_W+:DATA_CODE_W]),
          .data_o  (dec_data[bank][word]),
          .ce_o    (dec_word_ce[bank][word]),
          .ue_o    (dec_word_ue[bank][word]),
          .poison_o(dec_word_poison[bank][word])
      );
    end

    lgn_secded_dec #(
        .DATA_W (STRB_W),
        .CHECK_W(STRB_CHECK_W)
    ) u_strb_dec (
        .code_i  (ram_rdata[bank][BEAT_CODE_W+:STRB_CODE_W]),
        .data_o  (dec_strb[bank]),
        .ce_o    (dec_strb_ce[bank]),
        .ue_o    (dec_strb_ue[bank]),
        .poison_o(dec_strb_poison[bank])
    );
  end

  // READ REQUESTS
  assign rsp_beat = (rsp_q.beats[0] && !rsp_first_sent_q) ? 1'b0 : 1'b1;
  assign rsp_last = rsp_beat == 1'b1 || !rsp_q.beats[1];

  always_comb begin
    reader_req[READER_DA] = da_lbuf_rd_valid_i;
    reader_bank[READER_DA] = bank_of(da_lbuf_rd_i.src, da_lbuf_rd_i.beat);
    reader_row[READER_DA] = da_lbuf_rd_i.trk;

    reader_req[READER_AXI] = axi_lbuf_rd_valid_i &&
        32'(axi_count) + 32'(d_valid_q[READER_AXI]) < OUT_DEPTH;
    reader_bank[READER_AXI] = bank_of(axi_lbuf_rd_i.src, axi_lbuf_rd_i.beat);
    reader_row[READER_AXI] = axi_lbuf_rd_i.trk;

    reader_req[READER_RSP] = rsp_active_q &&
        32'(rsp_count) + 32'(d_valid_q[READER_RSP]) < OUT_DEPTH;
    reader_bank[READER_RSP] = bank_of(rsp_q.src, rsp_beat);
    reader_row[READER_RSP] = rsp_q.holder;

    reader_req[READER_FILL] = f0_valid_q && f0_needs_read && f2_free_next;
    reader_bank[READER_FILL] = bank_of(LB_REQ, f0_q.beat);
    reader_row[READER_FILL] = f0_q.trk;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_LB_BANKS; bank++) begin
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        bank_req[bank][reader] = reader_req[reader] && int'(reader_bank[reader]) == bank;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_LB_BANKS; bank++) begin : g_arb
    lgn_rr_arb #(
        .NUM(NUM_READERS)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_req[bank]),
        .advance_i  (bank_gnt_valid[bank]),
        .gnt_o      (bank_gnt[bank]),
        .gnt_idx_o  (bank_gnt_idx[bank]),
        .gnt_valid_o(bank_gnt_valid[bank])
    );
  end

  always_comb begin
    reader_gnt = '0;
    for (int bank = 0; bank < NUM_LB_BANKS; bank++) begin
      reader_gnt |= bank_gnt[bank];
      ram_re[bank]    = bank_gnt_valid[bank];
      ram_raddr[bank] = reader_row[bank_gnt_idx[bank]];
    end
  end

  assign lbuf_da_rd_ready_o  = reader_gnt[READER_DA];
  assign lbuf_axi_rd_ready_o = reader_gnt[READER_AXI];

  // READ DATA
  // A row not written since its tracker was allocated reads as zero without a check,
  // because the RAM still holds stale or random contents there.
  function automatic logic row_valid(input logic [LB_BANK_W-1:0] bank, input logic [TRK_W-1:0] row,
                                     input logic [TRACKERS-1:0][NUM_BEATS-1:0] written,
                                     input logic [TRACKERS-1:0][NUM_BEATS-1:0] filled,
                                     input logic [TRACKERS-1:0][NUM_BEATS-1:0] victim);
    if (bank[1]) return victim[row][bank[0]];
    return written[row][bank[0]] || filled[row][bank[0]];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= '0;
    end else begin
      d_valid_q <= reader_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (reader_gnt[reader]) begin
        d_bank_q[reader] <= reader_bank[reader];
        d_row_q[reader] <= reader_row[reader];
        d_row_valid_q[reader] <= row_valid(
            reader_bank[reader], reader_row[reader], written_q, filled_q, victim_q
        );
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      logic [LB_BANK_W-1:0] bank;
      bank = d_bank_q[reader];
      d_beat[reader] = '0;
      d_ce[reader] = 1'b0;
      d_ue[reader] = 1'b0;
      d_err_word[reader] = '0;
      if (d_row_valid_q[reader]) begin
        d_beat[reader].data   = dec_data[bank];
        d_beat[reader].strb   = dec_strb[bank];
        d_beat[reader].poison = dec_word_ue[bank] | dec_word_poison[bank];

        // Strobes that cannot be trusted are read as all set, with every word poisoned, so
        // no byte of the beat can pass as clean data.
        if (dec_strb_ue[bank] || dec_strb_poison[bank]) begin
          d_beat[reader].strb   = '1;
          d_beat[reader].poison = '1;
        end
        d_ce[reader] = |dec_word_ce[bank] || dec_strb_ce[bank];
        d_ue[reader] = |dec_word_ue[bank] || dec_strb_ue[bank];

        // Lowest uncorrectable word, else lowest correctable word
        if (dec_strb_ce[bank]) d_err_word[reader] = WORD_SEL_W'(WORDS_PER_BEAT);
        for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
          if (dec_word_ce[bank][word]) d_err_word[reader] = WORD_SEL_W'(word);
        end
        if (d_ue[reader]) begin
          if (dec_strb_ue[bank]) d_err_word[reader] = WORD_SEL_W'(WORDS_PER_BEAT);
          for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
            if (dec_word_ue[bank][word]) d_err_word[reader] = WORD_SEL_W'(word);
          end
        end
      end
    end
  end

  // DATA ARRAY RETURN
  assign lbuf_da_rd_valid_o = d_valid_q[READER_DA];
  assign lbuf_da_rd_o = d_beat[READER_DA];

  // MEMORY WRITE RETURN
  assign axi_push = d_valid_q[READER_AXI];

  lgn_fifo #(
      .WIDTH($bits(lgn_lbuf_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_axi_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_push),
      .in_ready_o (axi_ready),
      .in_data_i  (d_beat[READER_AXI]),
      .out_valid_o(lbuf_axi_rd_valid_o),
      .out_ready_i(axi_lbuf_rd_ready_i),
      .out_data_o (lbuf_axi_rd_o),
      .count_o    (axi_count)
  );

  // RESPONSE SEQUENCER
  assign lbuf_trk_rsp_ready_o = !rsp_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_active_q <= 1'b0;
    end else if (trk_lbuf_rsp_valid_i && !rsp_active_q) begin
      rsp_active_q <= 1'b1;
    end else if (reader_gnt[READER_RSP] && rsp_last) begin
      rsp_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_first_sent_q <= 1'b0;
    end else if (trk_lbuf_rsp_valid_i && !rsp_active_q) begin
      rsp_first_sent_q <= 1'b0;
    end else if (reader_gnt[READER_RSP]) begin
      rsp_first_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_lbuf_rsp_valid_i && !rsp_active_q) begin
      rsp_q <= trk_lbuf_rsp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reader_gnt[READER_RSP]) begin
      rsp_d_trk_q  <= rsp_q.trk;
      rsp_d_port_q <= rsp_q.port;
      rsp_d_rid_q  <= rsp_q.rid;
      rsp_d_last_q <= rsp_last;
    end
  end

  always_comb begin
    rsp_in                = '0;
    rsp_in.trk            = rsp_d_trk_q;
    rsp_in.rsp.port       = rsp_d_port_q;
    rsp_in.rsp.rsp.rtype  = RSP_DATA;
    rsp_in.rsp.rsp.rid    = rsp_d_rid_q;
    rsp_in.rsp.rsp.data   = d_beat[READER_RSP].data;
    rsp_in.rsp.rsp.poison = |d_beat[READER_RSP].poison;
    rsp_in.rsp.rsp.last   = rsp_d_last_q;
  end

  lgn_fifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_rsp_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (d_valid_q[READER_RSP]),
      .in_ready_o (rsp_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(lbuf_rsp_valid_o),
      .out_ready_i(rsp_lbuf_ready_i),
      .out_data_o (rsp_out),
      .count_o    (rsp_count)
  );

  assign lbuf_rsp_o = rsp_out.rsp;
  assign lbuf_trk_rsp_done_valid_o = lbuf_rsp_valid_o && rsp_lbuf_ready_i && rsp_out.rsp.rsp.last;
  assign lbuf_trk_rsp_done_trk_o = rsp_out.trk;

  // FILL MERGE
  // A fill beat reads the request line only when ingress wrote that beat. The merged row
  // is written at once or parked in F2 when ingress holds the port, and F0 waits until F2
  // is certain to be free for the beat behind it.
  assign f0_needs_read = written_q[f0_q.trk][f0_q.beat];
  assign f2_write = f2_valid_q && !(ing_lbuf_wr_valid_i && ing_lbuf_wr_i.beat == f2_beat_q);
  assign f1_write = f1_valid_q && !f2_valid_q &&
      !(ing_lbuf_wr_valid_i && ing_lbuf_wr_i.beat == f1_q.beat);
  assign f1_skid = f1_valid_q && !f1_write;
  assign f2_free_next = !(f2_valid_q && !f2_write) && !f1_skid;
  assign f0_advance = f0_valid_q && f2_free_next && (!f0_needs_read || reader_gnt[READER_FILL]);
  assign lbuf_axi_fill_ready_o = !f0_valid_q || f0_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f0_valid_q <= 1'b0;
    end else if (lbuf_axi_fill_ready_o) begin
      f0_valid_q <= axi_lbuf_fill_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_lbuf_fill_valid_i && lbuf_axi_fill_ready_o) begin
      f0_q <= axi_lbuf_fill_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f0_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_advance) begin
      f1_q <= f0_q;
      f1_did_read_q <= f0_needs_read;
    end
  end

  assign f1_bank = bank_of(LB_REQ, f1_q.beat);

  // Merge keeps ingress bytes, poisons a word that memory poisoned unless ingress wrote all
  // of it, and keeps ingress poison on the words ingress touched.
  always_comb begin
    logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] merged;
    logic [WORDS_PER_BEAT-1:0] merged_poison;
    logic [STRB_W-1:0] strobes;
    logic strobes_bad;
    logic fill_bad;
    strobes = f1_did_read_q ? dec_strb[f1_bank] : '0;
    strobes_bad = f1_did_read_q && (dec_strb_ue[f1_bank] || dec_strb_poison[f1_bank]);
    fill_bad = f1_q.poison || f1_q.err;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] word_strobes;
      logic stored_bad;
      word_strobes = strobes[word*8+:8];
      stored_bad   = dec_word_ue[f1_bank][word] || dec_word_poison[f1_bank][word];
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        merged[word][byte_index*8+:8] = word_strobes[byte_index] ?
            dec_data[f1_bank][word][byte_index*8+:8] :
            f1_q.data[word*WORD_W+byte_index*8+:8];
      end
      merged_poison[word] = strobes_bad || (|word_strobes && stored_bad) ||
          (!(&word_strobes) && fill_bad);
    end
    fill_merged = merged;
    fill_merged_poison = merged_poison;
    fill_strobes = strobes_bad ? '1 : strobes;
  end


  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_fill_enc
    lgn_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(DATA_CHECK_W)
    ) u_enc (
        .data_i  (fill_merged[word]),
        .poison_i(fill_merged_poison[word]),
        .code_o  (f1_code[word*DATA_CODE_W+:DATA_CODE_W])
    );
  end

  lgn_secded_enc #(
      .DATA_W (STRB_W),
      .CHECK_W(STRB_CHECK_W)
  ) u_fill_strb_enc (
      .data_i  (fill_strobes),
      .poison_i(1'b0),
      .code_o  (f1_code[BEAT_CODE_W+:STRB_CODE_W])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
    end else if (f1_skid || f2_write) begin
      f2_valid_q <= f1_skid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_skid) begin
      f2_code_q <= f1_code;
      f2_trk_q  <= f1_q.trk;
      f2_beat_q <= f1_q.beat;
      f2_err_q  <= f1_q.err;
    end
  end

  assign fill_wr_valid = f2_write || f1_write;
  assign fill_wr_trk = f2_write ? f2_trk_q : f1_q.trk;
  assign fill_wr_beat = f2_write ? f2_beat_q : f1_q.beat;
  assign fill_wr_err = f2_write ? f2_err_q : f1_q.err;

  // LINE STATE
  assign fill_done = fill_wr_valid && fill_seen_q[fill_wr_trk][!fill_wr_beat];
  assign vic_done = da_lbuf_vic_valid_i && victim_q[da_lbuf_vic_i.trk][!da_lbuf_vic_i.beat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q   <= '0;
      filled_q    <= '0;
      victim_q    <= '0;
      fill_seen_q <= '0;
      fill_err_q  <= '0;
    end else if (ing_lbuf_alloc_valid_i || ing_lbuf_wr_valid_i || fill_wr_valid ||
                 da_lbuf_vic_valid_i) begin
      if (ing_lbuf_alloc_valid_i) begin
        written_q[ing_lbuf_alloc_trk_i]   <= '0;
        filled_q[ing_lbuf_alloc_trk_i]    <= '0;
        victim_q[ing_lbuf_alloc_trk_i]    <= '0;
        fill_seen_q[ing_lbuf_alloc_trk_i] <= '0;
        fill_err_q[ing_lbuf_alloc_trk_i[IDX_W-1:0]] <= 1'b0;
      end
      if (ing_lbuf_wr_valid_i) begin
        written_q[ing_lbuf_wr_i.trk][ing_lbuf_wr_i.beat] <= 1'b1;
      end
      if (fill_wr_valid) begin
        filled_q[fill_wr_trk][fill_wr_beat] <= 1'b1;
        if (fill_done) begin
          fill_seen_q[fill_wr_trk] <= '0;
          fill_err_q[fill_wr_trk[IDX_W-1:0]] <= 1'b0;
        end else begin
          fill_seen_q[fill_wr_trk][fill_wr_beat] <= 1'b1;
          fill_err_q[fill_wr_trk[IDX_W-1:0]] <= trk_bit(
              NUM_TRK'(fill_err_q), fill_wr_trk
          ) || fill_wr_err;
        end
      end
      if (da_lbuf_vic_valid_i) begin
        victim_q[da_lbuf_vic_i.trk][da_lbuf_vic_i.beat] <= 1'b1;
      end
    end
  end

  // DONE EVENTS
  // Done pulses leave one cycle after the write, so a read asked for afterwards sees it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_done_valid_q <= 1'b0;
      vic_done_valid_q  <= 1'b0;
    end else begin
      fill_done_valid_q <= fill_done;
      vic_done_valid_q  <= vic_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_done) begin
      fill_done_q.trk <= fill_wr_trk;
      fill_done_q.err <= trk_bit(NUM_TRK'(fill_err_q), fill_wr_trk) || fill_wr_err;
    end
    if (vic_done) begin
      vic_done_trk_q <= da_lbuf_vic_i.trk;
    end
  end

  assign lbuf_trk_fill_done_valid_o = fill_done_valid_q;
  assign lbuf_trk_fill_done_o       = fill_done_q;
  assign lbuf_trk_vic_done_valid_o  = vic_done_valid_q;
  assign lbuf_trk_vic_done_trk_o    = vic_done_trk_q;

  // ERROR EVENTS
  // Each read gives at most one event, and the four readers can find errors in one cycle.
  // Every event of the cycle is counted on its record's port, so no read waits for them.
  always_comb begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      logic [LB_BANK_W-1:0] bank;
      bank = d_bank_q[reader];
      err_ue[reader] = d_valid_q[reader] && d_ue[reader];
      err_ce[reader] = d_valid_q[reader] && d_ce[reader] && !d_ue[reader];
      err_info[reader] = ERR_INFO_W'({d_err_word[reader], bank[0], bank[1], d_row_q[reader]});
    end
  end

  lgn_err_merge #(
      .NUM    (NUM_READERS),
      .UE_CODE(ERR_LBUF_UE),
      .CE_CODE(ERR_LBUF_CE)
  ) u_err_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ue_i    (err_ue),
      .ce_i    (err_ce),
      .info_i  (err_info),
      .ue_evt_o(lbuf_err_o),
      .ce_evt_o(lbuf_ce_err_o)
  );

endmodule
