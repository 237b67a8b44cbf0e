// AXI4 master of one slice: line reads and writes by tracker ID, stray response filter.
module lgn_axi_master
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

    // TRACKERS
    input  logic          trk_axi_rd_valid_i,
    output logic          axi_trk_rd_ready_o,
    input  lgn_mem_rd_t   trk_axi_rd_i,
    input  logic          trk_axi_wr_valid_i,
    output logic          axi_trk_wr_ready_o,
    input  lgn_mem_wr_t   trk_axi_wr_i,
    output logic          axi_trk_bdone_valid_o,
    output lgn_mem_done_t axi_trk_bdone_o,

    // LINE BUFFER
    output logic           axi_lbuf_rd_valid_o,
    input  logic           lbuf_axi_rd_ready_i,
    output lgn_lbuf_rd_t   axi_lbuf_rd_o,
    input  logic           lbuf_axi_rd_valid_i,
    output logic           axi_lbuf_rd_ready_o,
    input  lgn_lbuf_beat_t lbuf_axi_rd_i,
    output logic           axi_lbuf_fill_valid_o,
    input  logic           lbuf_axi_fill_ready_i,
    output lgn_fill_beat_t axi_lbuf_fill_o,

    // AXI4
    output logic        axi_mem_ar_valid_o,
    input  logic        mem_axi_ar_ready_i,
    output lgn_axi_ax_t axi_mem_ar_o,
    output logic        axi_mem_aw_valid_o,
    input  logic        mem_axi_aw_ready_i,
    output lgn_axi_ax_t axi_mem_aw_o,
    output logic        axi_mem_w_valid_o,
    input  logic        mem_axi_w_ready_i,
    output lgn_axi_w_t  axi_mem_w_o,
    input  logic        mem_axi_r_valid_i,
    output logic        axi_mem_r_ready_o,
    input  lgn_axi_r_t  mem_axi_r_i,
    input  logic        mem_axi_b_valid_i,
    output logic        axi_mem_b_ready_o,
    input  lgn_axi_b_t  mem_axi_b_i,

    // ERRORS
    output lgn_err_evt_t axi_err_o
);

  // SIZE LIMITS
  if (size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(DEFAULT_SETS, NUM_WAYS, TRACKERS));
  end

  localparam int unsigned AX_W = $bits(lgn_axi_ax_t);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned DESC_DEPTH = 4;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    lgn_lb_kind_e     src;
  } wr_job_t;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    lgn_lb_kind_e      src;
    logic [BEAT_W-1:0] beat;
  } wr_desc_t;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    lgn_axi_w_t       w;
  } wr_beat_t;

  localparam int unsigned JOB_W = $bits(wr_job_t);
  localparam int unsigned DESC_W = $bits(wr_desc_t);
  localparam int unsigned BEAT_REC_W = $bits(wr_beat_t);
  localparam int unsigned FILL_W = $bits(lgn_fill_beat_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  // RESET RELEASE
  logic                              run_q;

  // PER ID STATE
  // IDs are tracker indices. An R or B with an ID at or above TRACKERS matches no entry.
  logic           [    TRACKERS-1:0] rd_live_q;  // AR handshaken, beats to come
  logic           [    TRACKERS-1:0] rd_beat_q;  // index of the next R beat
  logic           [    TRACKERS-1:0] wr_live_q;  // write accepted
  logic           [    TRACKERS-1:0] wr_aw_q;  // AW handshaken
  logic           [    TRACKERS-1:0] wr_w_q;  // last W beat handshaken
  logic           [    TRACKERS-1:0] r_id_hit;
  logic           [    TRACKERS-1:0] b_id_hit;

  // READ ADDRESS
  lgn_axi_ax_t                       ar_in;
  logic                              ar_in_ready;
  logic                              rd_accept;
  logic                              ar_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic           [FIFO_COUNT_W-1:0] ar_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL

  // WRITE ADDRESS AND JOBS
  lgn_axi_ax_t                       aw_in;
  logic                              aw_in_ready;
  logic                              job_in_ready;
  logic                              wr_accept;
  logic                              aw_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic           [FIFO_COUNT_W-1:0] aw_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL
  wr_job_t                           job_in;
  wr_job_t                           job_head;
  logic                              job_valid;
  logic                              job_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic           [ JOB_COUNT_W-1:0] job_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL

  // WRITE DATA
  logic                              beat_sel_q;
  logic                              lbuf_rd_fire;
  logic                              desc_in_ready;
  wr_desc_t                          desc_in;
  wr_desc_t                          desc_head;
  // verilator lint_off UNUSEDSIGNAL
  logic                              desc_valid;  // a returned beat always has its descriptor
  // verilator lint_on UNUSEDSIGNAL
  logic                              lbuf_data_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic           [DESC_COUNT_W-1:0] desc_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL
  wr_beat_t                          wbeat_in;
  wr_beat_t                          wbeat_out;
  logic                              wbeat_in_ready;
  logic                              w_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic           [FIFO_COUNT_W-1:0] w_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL

  // READ DATA
  logic                              r_in_ready;
  logic                              r_fire;
  logic                              r_match;
  lgn_fill_beat_t                    fill_in;
  // verilator lint_off UNUSEDSIGNAL
  logic           [FIFO_COUNT_W-1:0] r_count;  // flow control uses the ready outputs only
  // verilator lint_on UNUSEDSIGNAL

  // WRITE RESPONSE
  logic                              b_fire;
  logic                              b_match;
  logic                              bdone_valid_q;
  lgn_mem_done_t                     bdone_q;

  // STRAY RESPONSES
  logic                              r_stray;
  logic                              b_stray;
  logic                              r_stray_q;
  logic                              b_stray_q;
  logic           [    AXI_ID_W-1:0] r_stray_id_q;
  logic           [    AXI_ID_W-1:0] b_stray_id_q;

  // RESET RELEASE
  // A FIFO shows ready while it is held in reset, so every ready of the block is gated
  // with this flag, which rises in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (!run_q) begin
      run_q <= 1'b1;
    end
  end

  // READ ADDRESS
  always_comb begin
    ar_in = '0;
    ar_in.id = trk_axi_rd_i.trk;
    ar_in.addr = {trk_axi_rd_i.line, OFFSET_W'(0)};
    ar_in.len = AXI_LEN_LINE;
    ar_in.size = AXI_SIZE_BEAT;
    ar_in.burst = AXI_BURST_INCR;
  end

  assign axi_trk_rd_ready_o = run_q && ar_in_ready;
  assign rd_accept = trk_axi_rd_valid_i && axi_trk_rd_ready_o;

  lgn_fifo #(
      .WIDTH(AX_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_accept),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(axi_mem_ar_valid_o),
      .out_ready_i(mem_axi_ar_ready_i),
      .out_data_o (axi_mem_ar_o),
      .count_o    (ar_count)
  );

  assign ar_fire = axi_mem_ar_valid_o && mem_axi_ar_ready_i;

  // WRITE ADDRESS AND JOBS
  always_comb begin
    aw_in = '0;
    aw_in.id = trk_axi_wr_i.trk;
    aw_in.addr = {trk_axi_wr_i.line, OFFSET_W'(0)};
    aw_in.len = AXI_LEN_LINE;
    aw_in.size = AXI_SIZE_BEAT;
    aw_in.burst = AXI_BURST_INCR;
    job_in.trk = trk_axi_wr_i.trk;
    job_in.src = trk_axi_wr_i.src;
  end

  assign axi_trk_wr_ready_o = run_q && aw_in_ready && job_in_ready;
  assign wr_accept = trk_axi_wr_valid_i && axi_trk_wr_ready_o;

  lgn_fifo #(
      .WIDTH(AX_W),
      .DEPTH(FIFO_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_accept),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(axi_mem_aw_valid_o),
      .out_ready_i(mem_axi_aw_ready_i),
      .out_data_o (axi_mem_aw_o),
      .count_o    (aw_count)
  );

  assign aw_fire = axi_mem_aw_valid_o && mem_axi_aw_ready_i;

  lgn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_accept),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  // LINE BUFFER READS FOR W
  // Every read request gets a descriptor, so the returned beat knows its ID and strobes.
  assign axi_lbuf_rd_valid_o = job_valid && desc_in_ready;
  assign axi_lbuf_rd_o.src = job_head.src;
  assign axi_lbuf_rd_o.trk = job_head.trk;
  assign axi_lbuf_rd_o.beat = beat_sel_q;
  assign lbuf_rd_fire = axi_lbuf_rd_valid_o && lbuf_axi_rd_ready_i;
  assign job_pop = lbuf_rd_fire && (beat_sel_q == 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_sel_q <= 1'b0;
    end else if (lbuf_rd_fire) begin
      beat_sel_q <= !beat_sel_q;
    end
  end

  assign desc_in.trk  = job_head.trk;
  assign desc_in.src  = job_head.src;
  assign desc_in.beat = beat_sel_q;

  lgn_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lbuf_rd_fire),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in),
      .out_valid_o(desc_valid),
      .out_ready_i(lbuf_data_fire),
      .out_data_o (desc_head),
      .count_o    (desc_count)
  );

  // W BEATS
  assign axi_lbuf_rd_ready_o = run_q && wbeat_in_ready;
  assign lbuf_data_fire = lbuf_axi_rd_valid_i && axi_lbuf_rd_ready_o;

  always_comb begin
    wbeat_in.trk = desc_head.trk;
    wbeat_in.w.data = lbuf_axi_rd_i.data;
    wbeat_in.w.strb = (desc_head.src == LB_VIC) ? '1 : lbuf_axi_rd_i.strb;
    wbeat_in.w.last = desc_head.beat == 1'b1;
    wbeat_in.w.user = |lbuf_axi_rd_i.poison;
  end

  lgn_fifo #(
      .WIDTH(BEAT_REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lbuf_data_fire),
      .in_ready_o (wbeat_in_ready),
      .in_data_i  (wbeat_in),
      .out_valid_o(axi_mem_w_valid_o),
      .out_ready_i(mem_axi_w_ready_i),
      .out_data_o (wbeat_out),
      .count_o    (w_count)
  );

  assign axi_mem_w_o = wbeat_out.w;
  assign w_fire = axi_mem_w_valid_o && mem_axi_w_ready_i;

  // READ DATA
  // A beat matches only after its AR handshake and within the burst length.
  assign axi_mem_r_ready_o = run_q && r_in_ready;
  assign r_fire = mem_axi_r_valid_i && axi_mem_r_ready_o;
  assign r_match = (rd_live_q & r_id_hit) != '0;
  assign r_stray = r_fire && !r_match;

  // RLAST is not used, the beat count decides
  logic unused_rlast;
  assign unused_rlast = mem_axi_r_i.last;

  always_comb begin
    fill_in.trk = mem_axi_r_i.id;
    fill_in.beat = (rd_beat_q & r_id_hit) != '0;
    fill_in.data = mem_axi_r_i.data;
    fill_in.poison = mem_axi_r_i.user;
    fill_in.err = mem_axi_r_i.resp[1];
  end

  lgn_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_fire && r_match),
      .in_ready_o (r_in_ready),
      .in_data_i  (fill_in),
      .out_valid_o(axi_lbuf_fill_valid_o),
      .out_ready_i(lbuf_axi_fill_ready_i),
      .out_data_o (axi_lbuf_fill_o),
      .count_o    (r_count)
  );

  // WRITE RESPONSE
  // A B matches only after the AW handshake and the last W beat of its ID.
  assign axi_mem_b_ready_o = run_q;
  assign b_fire = mem_axi_b_valid_i && axi_mem_b_ready_o;
  assign b_match = (wr_live_q & wr_aw_q & wr_w_q & b_id_hit) != '0;
  assign b_stray = b_fire && !b_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_valid_q <= 1'b0;
    end else if (bdone_valid_q || b_fire) begin
      bdone_valid_q <= b_fire && b_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_q <= '0;
    end else if (b_fire && b_match) begin
      bdone_q.trk <= mem_axi_b_i.id;
      bdone_q.err <= mem_axi_b_i.resp[1];
    end
  end

  assign axi_trk_bdone_valid_o = bdone_valid_q;
  assign axi_trk_bdone_o = bdone_q;

  // PER ID STATE
  for (genvar id = 0; id < TRACKERS; id++) begin : g_id
    logic rd_set;
    logic rd_beat;
    logic wr_set;
    logic aw_set;
    logic w_set;
    logic wr_clear;

    assign r_id_hit[id] = mem_axi_r_i.id == AXI_ID_W'(id);
    assign b_id_hit[id] = mem_axi_b_i.id == AXI_ID_W'(id);
    assign rd_set = ar_fire && (axi_mem_ar_o.id == AXI_ID_W'(id));
    assign rd_beat = r_fire && r_match && r_id_hit[id];
    assign wr_set = wr_accept && (trk_axi_wr_i.trk == TRK_W'(id));
    assign aw_set = aw_fire && (axi_mem_aw_o.id == AXI_ID_W'(id));
    assign w_set = w_fire && wbeat_out.w.last && (wbeat_out.trk == TRK_W'(id));
    assign wr_clear = b_fire && b_match && b_id_hit[id];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_live_q[id] <= 1'b0;
        rd_beat_q[id] <= 1'b0;
      end else if (rd_set || rd_beat) begin
        rd_live_q[id] <= rd_set || (rd_beat_q[id] == 1'b0);
        rd_beat_q[id] <= !rd_set && (rd_beat_q[id] == 1'b0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_live_q[id] <= 1'b0;
        wr_aw_q[id] <= 1'b0;
        wr_w_q[id] <= 1'b0;
      end else if (wr_set || aw_set || w_set || wr_clear) begin
        wr_live_q[id] <= (wr_live_q[id] || wr_set) && !wr_clear;
        wr_aw_q[id] <= (wr_aw_q[id] || aw_set) && !wr_clear;
        wr_w_q[id] <= (wr_w_q[id] || w_set) && !wr_clear;
      end
    end
  end

  // STRAY RESPONSES
  // A stray R beat and a stray B can arrive in one cycle, and both go to the uncorrectable
  // record, so they leave as one event with one extra and the R beat is captured. Neither
  // channel waits for the event port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stray_q <= 1'b0;
      b_stray_q <= 1'b0;
    end else if (r_stray || b_stray || r_stray_q || b_stray_q) begin
      r_stray_q <= r_stray;
      b_stray_q <= b_stray;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stray_id_q <= '0;
    end else if (r_stray) begin
      r_stray_id_q <= mem_axi_r_i.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_stray_id_q <= '0;
    end else if (b_stray) begin
      b_stray_id_q <= mem_axi_b_i.id;
    end
  end

  always_comb begin
    axi_err_o = '0;
    if (r_stray_q) begin
      axi_err_o.valid = 1'b1;
      axi_err_o.code  = ERR_AXI_STRAY_R;
      axi_err_o.info  = ERR_INFO_W'(r_stray_id_q);
      axi_err_o.extra = ERR_EXTRA_W'(b_stray_q);
    end else if (b_stray_q) begin
      axi_err_o.valid = 1'b1;
      axi_err_o.code  = ERR_AXI_STRAY_B;
      axi_err_o.info  = ERR_INFO_W'(b_stray_id_q);
    end
  end

endmodule
