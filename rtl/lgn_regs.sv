// APB4 register block: configuration, maintenance, error records, interrupts, counters.
module lgn_regs
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned WAYS = NUM_WAYS  // reported in GEOMETRY, way masks stay NUM_WAYS bits
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

    // APB4
    input  logic                  apb_regs_psel_i,
    input  logic                  apb_regs_penable_i,
    input  logic                  apb_regs_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_regs_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_regs_pwdata_i,
    input  logic [           3:0] apb_regs_pstrb_i,
    input  logic [           2:0] apb_regs_pprot_i,
    output logic                  regs_apb_pready_o,
    output logic [APB_DATA_W-1:0] regs_apb_prdata_o,
    output logic                  regs_apb_pslverr_o,

    // SLICES
    output lgn_part_cfg_t                                   regs_slice_cfg_o,
    output logic                                            regs_slice_end_interval_o,
    output logic          [          15:0]                  regs_slice_scrub_period_o,
    output logic          [NUM_SLICES-1:0]                  regs_slice_mt_valid_o,
    output lgn_mt_cmd_t                                     regs_slice_mt_cmd_o,
    input  logic          [NUM_SLICES-1:0]                  slice_regs_mt_done_i,
    input  logic          [NUM_SLICES-1:0]                  slice_regs_sweep_done_i,
    output logic          [NUM_SLICES-1:0]                  regs_slice_cnt_valid_o,
    output lgn_cnt_req_t                                    regs_slice_cnt_req_o,
    input  logic          [NUM_SLICES-1:0]                  slice_regs_cnt_valid_i,
    input  logic          [NUM_SLICES-1:0][      CNT_W-1:0] slice_regs_cnt_value_i,
    input  lgn_err_evt_t  [NUM_SLICES-1:0][NUM_ERR_SRC-1:0] slice_regs_err_i,

    // INTERRUPTS
    output logic regs_irq_error_o,
    output logic regs_irq_maint_o
);

  // SIZE LIMITS
  if (size_problem(SETS, WAYS, NUM_TRK) != "") begin : g_size_check
    $error("%s", size_problem(SETS, WAYS, NUM_TRK));
  end

  localparam int unsigned NUM_RECORDS = 1 + 2 * NUM_SLICES;
  localparam int unsigned REC_COUNT_W = 16;
  localparam int unsigned SETS_LOG2 = $clog2(SETS);
  localparam int unsigned NUM_IRQ = 4;
  localparam int unsigned IRQ_REQ_ERR = 0;
  localparam int unsigned IRQ_CE = 1;
  localparam int unsigned IRQ_UE = 2;
  localparam int unsigned IRQ_MAINT_DONE = 3;
  localparam int unsigned CNT_TIMEOUT = 56;  // the specification allows 64 cycles
  localparam int unsigned CNT_TIMER_W = $clog2(CNT_TIMEOUT + 1);
  localparam logic [QUOTA_W-1:0] QUOTA_LIMIT = '1;
  localparam logic [31:0] GEOMETRY_VALUE = {8'(NUM_PORTS), 8'(NUM_SLICES), 8'(WAYS), 8'(SETS_LOG2)};

  typedef enum logic [1:0] {
    CNT_IDLE = 2'd0,
    CNT_WAIT = 2'd1,
    CNT_DONE = 2'd2
  } cnt_state_e;

  // Decoded register of the current access
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_GEOMETRY,
    SEL_CTRL,
    SEL_CMD,
    SEL_SCRUB,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_WAYMASK,
    SEL_QUOTA,
    SEL_STASH,
    SEL_MAINT_CMD,
    SEL_MAINT_ADDR_LO,
    SEL_MAINT_ADDR_HI,
    SEL_MAINT_STATUS,
    SEL_ERR_STATUS,
    SEL_ERR_INFO_LO,
    SEL_ERR_INFO_HI,
    SEL_CNT_SEL,
    SEL_CNT_DATA
  } sel_e;

  // REGISTERS
  logic alive_q;
  logic aging_miss_q;
  logic [INTERVAL_LOG2_W-1:0] interval_log2_q;
  logic [15:0] scrub_period_q;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask_q;
  logic [NUM_PARTS-1:0][31:0] quota_q;
  logic [NUM_PARTS-1:0] stash_en_q;
  logic [1:0] maint_op_q;
  logic [1:0] maint_scope_q;
  logic [PART_W-1:0] maint_part_q;
  logic [31:0] maint_addr_lo_q;
  logic [ADDR_W-33:0] maint_addr_hi_q;
  logic maint_busy_q;
  logic maint_done_q;
  logic [NUM_SLICES-1:0] maint_pending_q;
  logic [NUM_SLICES-1:0] maint_done_seen_q;
  logic [SLICE_W-1:0] cnt_slice_q;
  logic [PART_W-1:0] cnt_part_q;
  lgn_cnt_kind_e cnt_kind_q;
  cnt_state_e cnt_state_q;
  logic [CNT_TIMER_W-1:0] cnt_timer_q;
  logic [CNT_W-1:0] cnt_value_q;
  logic cnt_err_q;

  // ACCESS
  logic access;
  logic cnt_read;
  logic take;
  logic wr;
  logic resp_valid_q;
  logic [APB_DATA_W-1:0] resp_rdata;
  logic resp_slverr;
  logic [APB_DATA_W-1:0] resp_rdata_q;
  logic resp_slverr_q;
  sel_e sel;
  logic [PART_W-1:0] sel_part;
  logic [$clog2(NUM_RECORDS)-1:0] sel_rec;
  logic [APB_DATA_W-1:0] read_data;
  logic refuse;
  logic [APB_DATA_W-1:0] wdata;

  // ERROR RECORDS
  logic [NUM_RECORDS-1:0] rec_clear;
  logic [NUM_RECORDS-1:0] rec_clear_q;
  logic [NUM_RECORDS-1:0] rec_valid;
  logic [NUM_RECORDS-1:0] rec_overflow;
  lgn_err_code_e [NUM_RECORDS-1:0] rec_code;
  logic [NUM_RECORDS-1:0][REC_COUNT_W-1:0] rec_count;
  logic [NUM_RECORDS-1:0][ERR_INFO_W-1:0] rec_info;
  logic [NUM_RECORDS-1:0][SLICE_W-1:0] rec_slice;
  logic [NUM_RECORDS-1:0] rec_event;
  lgn_err_evt_t refused_evt_q;

  // APB DECODE
  assign wdata = apb_regs_pwdata_i;

  always_comb begin
    sel = SEL_NONE;
    sel_part = apb_regs_paddr_i[7:4];
    sel_rec = '0;
    if (apb_regs_paddr_i[1:0] == 2'b00) begin
      unique casez (apb_regs_paddr_i)
        REG_ID: sel = SEL_ID;
        REG_GEOMETRY: sel = SEL_GEOMETRY;
        REG_CTRL: sel = SEL_CTRL;
        REG_CMD: sel = SEL_CMD;
        REG_SCRUB: sel = SEL_SCRUB;
        REG_STATUS: sel = SEL_STATUS;
        REG_IRQ_STATUS: sel = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE: sel = SEL_IRQ_ENABLE;
        12'h1?0: sel = SEL_WAYMASK;
        12'h1?4: sel = SEL_QUOTA;
        12'h1?8: sel = SEL_STASH;
        REG_MAINT_CMD: sel = SEL_MAINT_CMD;
        REG_MAINT_ADDR_LO: sel = SEL_MAINT_ADDR_LO;
        REG_MAINT_ADDR_HI: sel = SEL_MAINT_ADDR_HI;
        REG_MAINT_STATUS: sel = SEL_MAINT_STATUS;
        12'h300: sel = SEL_ERR_STATUS;
        12'h304: sel = SEL_ERR_INFO_LO;
        12'h308: sel = SEL_ERR_INFO_HI;
        12'h4?0, 12'h4?4, 12'h4?8: begin
          unique case (apb_regs_paddr_i[3:2])
            2'd0: sel = SEL_ERR_STATUS;
            2'd1: sel = SEL_ERR_INFO_LO;
            default: sel = SEL_ERR_INFO_HI;
          endcase
          sel_rec = {1'b0, apb_regs_paddr_i[7:5], 1'b0} + 5'd1 + 5'(apb_regs_paddr_i[4]);
        end
        REG_CNT_SEL: sel = SEL_CNT_SEL;
        REG_CNT_DATA: sel = SEL_CNT_DATA;
        default: sel = SEL_NONE;
      endcase
    end
  end

  // READ DATA
  always_comb begin
    read_data = '0;
    unique case (sel)
      SEL_ID: read_data = LGN_ID_VALUE;
      SEL_GEOMETRY: read_data = GEOMETRY_VALUE;
      SEL_CTRL: read_data = {19'd0, interval_log2_q, 7'd0, aging_miss_q};
      SEL_SCRUB: read_data = {16'd0, scrub_period_q};
      SEL_STATUS: read_data = {23'd0, maint_busy_q, slice_regs_sweep_done_i};
      SEL_IRQ_STATUS: read_data = {28'd0, irq_status_q};
      SEL_IRQ_ENABLE: read_data = {28'd0, irq_enable_q};
      SEL_WAYMASK: read_data = {16'd0, way_mask_q[sel_part]};
      SEL_QUOTA: read_data = quota_q[sel_part];
      SEL_STASH: read_data = {31'd0, stash_en_q[sel_part]};
      SEL_MAINT_CMD: read_data = {20'd0, maint_part_q, 2'd0, maint_scope_q, 2'd0, maint_op_q};
      SEL_MAINT_ADDR_LO: read_data = maint_addr_lo_q;
      SEL_MAINT_ADDR_HI: read_data = {12'd0, maint_addr_hi_q};
      SEL_MAINT_STATUS: read_data = {30'd0, maint_done_q, maint_busy_q};
      SEL_ERR_STATUS: begin
        read_data = {
          rec_valid[sel_rec],
          rec_overflow[sel_rec],
          1'b0,
          rec_code[sel_rec],
          8'd0,
          rec_count[sel_rec]
        };
      end
      SEL_ERR_INFO_LO: read_data = rec_info[sel_rec][31:0];
      SEL_ERR_INFO_HI: begin
        // Only the request record names a slice, the bits are reserved in the others
        read_data = {
          5'd0,
          (sel_rec == '0) ? rec_slice[sel_rec] : SLICE_W'(0),
          4'd0,
          rec_info[sel_rec][ERR_INFO_W-1:32]
        };
      end
      SEL_CNT_SEL: read_data = {14'd0, cnt_kind_q, 4'd0, cnt_part_q, 5'd0, cnt_slice_q};
      default: read_data = '0;
    endcase
  end

  // REFUSED WRITES
  always_comb begin
    refuse = 1'b0;
    unique case (sel)
      SEL_CTRL: begin
        refuse = (wdata[12:8] < 5'(INTERVAL_LOG2_MIN)) || (wdata[12:8] > 5'(INTERVAL_LOG2_MAX));
      end
      SEL_WAYMASK: refuse = wdata[WAYS-1:0] == '0;
      SEL_QUOTA: refuse = wdata[31];
      SEL_MAINT_CMD: begin
        refuse = !(wdata[1:0] inside {MT_OP_CLEAN, MT_OP_INVAL}) || (wdata[5:4] == 2'd3) ||
            maint_busy_q;
      end
      SEL_CNT_SEL: refuse = wdata[17:16] == 2'd3;
      default: refuse = 1'b0;
    endcase
  end

  // HANDSHAKE
  // PREADY stays low until the logic has left reset, so an access that starts during reset
  // completes with wait states. Every access completes with one wait state and a response
  // from flops, because the APB inputs arrive too late for the decode and read multiplexer
  // to reach the outputs in the same cycle. A CNT_DATA read waits for the slice.
  assign access = apb_regs_psel_i && apb_regs_penable_i && alive_q && !resp_valid_q;
  assign cnt_read = (sel == SEL_CNT_DATA) && !apb_regs_pwrite_i;
  assign take = access && (!cnt_read || (cnt_state_q == CNT_DONE));
  assign wr = take && apb_regs_pwrite_i;

  always_comb begin
    resp_rdata  = '0;
    resp_slverr = 1'b0;
    if (cnt_read) begin
      resp_rdata  = cnt_value_q;
      resp_slverr = cnt_err_q;
    end else if (sel == SEL_NONE) begin
      resp_slverr = 1'b1;
    end else if (apb_regs_pwrite_i) begin
      resp_slverr = refuse;
    end else begin
      resp_rdata = read_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else if (take || resp_valid_q) begin
      resp_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_rdata_q  <= '0;
      resp_slverr_q <= 1'b0;
    end else if (take || resp_valid_q) begin
      resp_rdata_q  <= take ? resp_rdata : '0;
      resp_slverr_q <= take && resp_slverr;
    end
  end

  assign regs_apb_pready_o  = resp_valid_q;
  assign regs_apb_prdata_o  = resp_rdata_q;
  assign regs_apb_pslverr_o = resp_slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_miss_q <= 1'b0;
      interval_log2_q <= INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
    end else if (wr && sel == SEL_CTRL && !refuse) begin
      aging_miss_q <= wdata[0];
      interval_log2_q <= wdata[12:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_period_q <= '0;
    end else if (wr && sel == SEL_SCRUB) begin
      scrub_period_q <= wdata[15:0];
    end
  end

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
    logic part_wr;
    assign part_wr = wr && !refuse && (sel_part == PART_W'(part));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_mask_q[part] <= '1;
      end else if (part_wr && sel == SEL_WAYMASK) begin
        way_mask_q[part] <= wdata[NUM_WAYS-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quota_q[part] <= 32'h7FFF_FFFF;
      end else if (part_wr && sel == SEL_QUOTA) begin
        quota_q[part] <= wdata;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_en_q[part] <= 1'b0;
      end else if (part_wr && sel == SEL_STASH) begin
        stash_en_q[part] <= wdata[0];
      end
    end
  end

  // Pending configuration to the slices, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_slice_cfg_o.aging_miss <= 1'b0;
      regs_slice_cfg_o.interval_log2 <= INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
      regs_slice_cfg_o.way_mask <= '1;
      regs_slice_cfg_o.quota <= '1;
      regs_slice_cfg_o.stash_en <= '0;
    end else begin
      regs_slice_cfg_o.aging_miss <= aging_miss_q;
      regs_slice_cfg_o.interval_log2 <= interval_log2_q;
      regs_slice_cfg_o.way_mask <= way_mask_q;
      for (int part = 0; part < NUM_PARTS; part++) begin
        regs_slice_cfg_o.quota[part] <= (quota_q[part][31:QUOTA_W] != '0) ? QUOTA_LIMIT :
            quota_q[part][QUOTA_W-1:0];
      end
      regs_slice_cfg_o.stash_en <= stash_en_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_slice_end_interval_o <= 1'b0;
    end else begin
      regs_slice_end_interval_o <= wr && (sel == SEL_CMD) && wdata[0];
    end
  end

  assign regs_slice_scrub_period_o = scrub_period_q;

  // MAINTENANCE
  logic maint_start;
  logic [LINE_ADDR_W-1:0] maint_line;
  logic [NUM_SLICES-1:0] maint_targets;
  logic [NUM_SLICES-1:0] maint_done_edge;
  logic [NUM_SLICES-1:0] maint_pending_next;
  logic maint_finish;

  assign maint_start = wr && (sel == SEL_MAINT_CMD) && !refuse;
  assign maint_line = {maint_addr_hi_q, maint_addr_lo_q[31:OFFSET_W]};
  assign maint_targets = (wdata[5:4] == MT_SCOPE_ADDR) ? NUM_SLICES'(1) << slice_of_line(
      maint_line
  ) : '1;

  // A slice reports completion with a pulse. Only a rising edge counts, so a level that
  // stays high cannot complete a later command.
  assign maint_done_edge = slice_regs_mt_done_i & ~maint_done_seen_q;
  assign maint_pending_next = maint_pending_q & ~maint_done_edge;
  assign maint_finish = maint_busy_q && (maint_pending_q != '0) && (maint_pending_next == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_seen_q <= '0;
    end else begin
      maint_done_seen_q <= slice_regs_mt_done_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_op_q <= '0;
      maint_scope_q <= '0;
      maint_part_q <= '0;
    end else if (maint_start) begin
      maint_op_q <= wdata[1:0];
      maint_scope_q <= wdata[5:4];
      maint_part_q <= wdata[11:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_addr_lo_q <= '0;
    end else if (wr && sel == SEL_MAINT_ADDR_LO) begin
      maint_addr_lo_q <= wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_addr_hi_q <= '0;
    end else if (wr && sel == SEL_MAINT_ADDR_HI) begin
      maint_addr_hi_q <= wdata[ADDR_W-33:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_busy_q <= 1'b0;
      maint_done_q <= 1'b0;
      maint_pending_q <= '0;
    end else if (maint_start) begin
      maint_busy_q <= 1'b1;
      maint_done_q <= 1'b0;
      maint_pending_q <= maint_targets;
    end else if (maint_busy_q) begin
      maint_pending_q <= maint_pending_next;
      if (maint_finish) begin
        maint_busy_q <= 1'b0;
        maint_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_slice_mt_valid_o <= '0;
    end else begin
      regs_slice_mt_valid_o <= maint_start ? maint_targets : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_slice_mt_cmd_o <= '0;
    end else if (maint_start) begin
      regs_slice_mt_cmd_o.op <= lgn_mt_op_e'(wdata[1:0]);
      regs_slice_mt_cmd_o.scope <= lgn_mt_scope_e'(wdata[5:4]);
      regs_slice_mt_cmd_o.part <= wdata[11:8];
      regs_slice_mt_cmd_o.line <= maint_line;
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_slice_q <= '0;
      cnt_part_q  <= '0;
      cnt_kind_q  <= CNT_HIT;
    end else if (wr && sel == SEL_CNT_SEL && !refuse) begin
      cnt_slice_q <= wdata[SLICE_W-1:0];
      cnt_part_q  <= wdata[8+:PART_W];
      cnt_kind_q  <= lgn_cnt_kind_e'(wdata[17:16]);
    end
  end

  assign regs_slice_cnt_req_o.kind = cnt_kind_q;
  assign regs_slice_cnt_req_o.part = cnt_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_state_q <= CNT_IDLE;
      cnt_timer_q <= '0;
      cnt_value_q <= '0;
      cnt_err_q <= 1'b0;
      regs_slice_cnt_valid_o <= '0;
    end else begin
      regs_slice_cnt_valid_o <= '0;
      unique case (cnt_state_q)
        CNT_IDLE: begin
          if (access && cnt_read) begin
            cnt_state_q <= CNT_WAIT;
            cnt_timer_q <= '0;
            regs_slice_cnt_valid_o[cnt_slice_q] <= 1'b1;
          end
        end
        CNT_WAIT: begin
          cnt_timer_q <= cnt_timer_q + 1'b1;
          if (slice_regs_cnt_valid_i[cnt_slice_q]) begin
            cnt_state_q <= CNT_DONE;
            cnt_value_q <= slice_regs_cnt_value_i[cnt_slice_q];
            cnt_err_q   <= 1'b0;
          end else if (cnt_timer_q == CNT_TIMER_W'(CNT_TIMEOUT)) begin
            // No answer: complete with an error rather than hang the bus.
            cnt_state_q <= CNT_DONE;
            cnt_value_q <= '0;
            cnt_err_q   <= 1'b1;
          end
        end
        default: begin
          if (!apb_regs_psel_i || take) begin
            cnt_state_q <= CNT_IDLE;
          end
        end
      endcase
    end
  end

  // ERROR RECORDS
  always_comb begin
    rec_clear = '0;
    if (wr && sel == SEL_ERR_STATUS && wdata[31]) begin
      rec_clear[sel_rec] = 1'b1;
    end
  end

  // The clear reaches the record one cycle after the write is decoded, at the edge that
  // completes the access, because the decode leaves no time for the count update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_clear_q <= '0;
    end else if ((rec_clear != '0) || (rec_clear_q != '0)) begin
      rec_clear_q <= rec_clear;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_evt_q <= '0;
    end else begin
      refused_evt_q.valid <= wr && refuse;
      refused_evt_q.code  <= ERR_REG_REFUSED;
      refused_evt_q.info  <= ERR_INFO_W'({wdata, apb_regs_paddr_i});
      refused_evt_q.extra <= '0;
    end
  end

  lgn_regs_err u_err (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_regs_err_i(slice_regs_err_i),
      .regs_err_i      (refused_evt_q),
      .rec_clear_i     (rec_clear_q),
      .rec_valid_o     (rec_valid),
      .rec_overflow_o  (rec_overflow),
      .rec_code_o      (rec_code),
      .rec_count_o     (rec_count),
      .rec_info_o      (rec_info),
      .rec_slice_o     (rec_slice),
      .rec_event_o     (rec_event)
  );

  // INTERRUPTS
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_REQ_ERR] = rec_event[0];
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      irq_set[IRQ_CE] |= rec_event[1+2*slice];
      irq_set[IRQ_UE] |= rec_event[2+2*slice];
    end
    irq_set[IRQ_MAINT_DONE] = maint_finish;
    irq_clear = (wr && sel == SEL_IRQ_STATUS) ? wdata[NUM_IRQ-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (irq_set != '0 || irq_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (wr && sel == SEL_IRQ_ENABLE) begin
      irq_enable_q <= wdata[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_irq_error_o <= 1'b0;
      regs_irq_maint_o <= 1'b0;
    end else begin
      regs_irq_error_o <= |(irq_status_q[IRQ_UE:IRQ_REQ_ERR] & irq_enable_q[IRQ_UE:IRQ_REQ_ERR]);
      regs_irq_maint_o <= irq_status_q[IRQ_MAINT_DONE] && irq_enable_q[IRQ_MAINT_DONE];
    end
  end

  // PSTRB and PPROT are ignored by the specification.
  logic unused_apb;
  assign unused_apb = ^{apb_regs_pstrb_i, apb_regs_pprot_i};

endmodule
