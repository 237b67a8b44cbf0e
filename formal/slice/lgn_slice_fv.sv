// One small slice with free neighbours constrained by lgn_slice_env_fv.
module lgn_slice_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS     = 4,
    parameter int unsigned WAYS     = 4,
    parameter int unsigned TRACKERS = 9,
    parameter int unsigned TAG_BITS = 3,  // free low tag bits with LGN_FV_LINES
    parameter int unsigned PART_BITS = 2,  // free low partition bits with LGN_FV_LINES
    parameter int unsigned PORT_BITS = 1,  // free low port bits with LGN_FV_LINES
    parameter int unsigned BUSY_STEPS = 66,  // cycles of fixed traffic with LGN_FV_BUSY
    parameter int unsigned FREE_HEADERS = 2  // request headers after the start with LGN_FV_FEW_REQUESTS
) (
    input logic clk_i,

    // DISTRIBUTOR
    input logic                                 dist_slice_req_valid_i,
    input lgn_slice_req_t                       dist_slice_req_i,
    input logic           [NUM_PORTS-1:0]       dist_slice_rsp_pop_i,
    input logic           [NUM_PORTS-1:0]       dist_slice_rej_pop_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_i,

    // AXI4 MEMORY
    input logic       mem_slice_ar_ready_i,
    input logic       mem_slice_aw_ready_i,
    input logic       mem_slice_w_ready_i,
    input logic       mem_slice_r_valid_i,
    input lgn_axi_r_t mem_slice_r_i,
    input logic       mem_slice_b_valid_i,
    input lgn_axi_b_t mem_slice_b_i,

    // REGISTERS
    input lgn_part_cfg_t               regs_slice_cfg_i,
    input logic                        regs_slice_end_interval_i,
    input logic          [       15:0] regs_slice_scrub_period_i,
    input logic                        regs_slice_mt_valid_i,
    input lgn_mt_cmd_t                 regs_slice_mt_cmd_i,
    input logic                        regs_slice_cnt_valid_i,
    input lgn_cnt_req_t                regs_slice_cnt_req_i
);

  // RESET
  // One cycle of reset at the start, then none.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // WARM START
  // With LGN_FV_WARM the neighbours stay idle, with the registers at their reset values,
  // for the SWEEP_CYCLES cycles of the reset sweep and its settling. With LGN_FV_BUSY the
  // fixed traffic of lgn_slice_script_fv follows for BUSY_STEPS cycles. The script
  // simulates all WARM_CYCLES cycles (sim -n in the .sby files must match) and starts the
  // proof from the state they leave, so the bound counts cycles of free traffic only. A
  // command or a register write during the sweep is therefore not part of such a proof.
  localparam int unsigned SWEEP_CYCLES = 12;
`ifdef LGN_FV_BUSY
  localparam int unsigned WARM_CYCLES = SWEEP_CYCLES + BUSY_STEPS;
`else
  localparam int unsigned WARM_CYCLES = SWEEP_CYCLES;
`endif

  logic [6:0] warm_q = '0;
  logic       open;

  always_ff @(posedge clk_i) begin
    if (warm_q != 7'(WARM_CYCLES)) begin
      warm_q <= warm_q + 7'd1;
    end
  end

`ifdef LGN_FV_WARM
  assign open = warm_q == 7'(WARM_CYCLES);
`else
  assign open = 1'b1;
`endif

  // FIXED NEIGHBOURS
  // With LGN_FV_FIXED_MEM the memory model of the script keeps answering after the
  // neighbours open, at its latency of one cycle, and with LGN_FV_FIXED_REGS the registers
  // keep the script's configuration and send no boundary, command or scrub step. The
  // deeper proofs use them to reach responses within their bound. The script's clock then
  // runs on past the warm cycles, because the memory model times its answers by it.
  logic [6:0] script_cycle;
  logic       fixed_mem;
  logic       fixed_regs;

`ifdef LGN_FV_FIXED_MEM
  logic [6:0] script_cycle_q = '0;

  always_ff @(posedge clk_i) begin
    if (script_cycle_q != '1) begin
      script_cycle_q <= script_cycle_q + 7'd1;
    end
  end

  assign script_cycle = script_cycle_q;
  assign fixed_mem    = 1'b1;
`else
  assign script_cycle = warm_q;
  assign fixed_mem    = 1'b0;
`endif
`ifdef LGN_FV_FIXED_REGS
  assign fixed_regs = 1'b1;
`else
  assign fixed_regs = 1'b0;
`endif

  // REDUCED STIMULUS
  // With LGN_FV_LINES the ownership, occupancy and quota tasks narrow the stimulus, each
  // restriction below with its reason.
  // - Requests and commands by address use tags below 2^TAG_BITS and partitions below
  //   2^PART_BITS. Other lines and partitions behave alike, and illegal partition numbers of
  //   16 or more still come.
  // - A quota is read up to 31 lines, because a quota at or above the 16 lines of the slice
  //   never limits allocation. Only the way mask bits below WAYS are used.
  // - The interval length is 2^24 misses, far beyond the bound, so boundaries come from
  //   END_INTERVAL only.
  // - With LGN_FV_SCRUB the scrub period is below 16. The scrub counter starts at zero
  //   after the sweep, so a longer period has no step within the bound. Without bit flips
  //   a scrub step changes no tag entry or occupancy, but it takes a tracker and a tag
  //   pipeline slot. The other tasks keep the scrubber off to save processor time, and
  //   from the busy start no scrub step reaches T4 within 10 cycles anyway.
  // - No counter is read, because a read changes no state.
  // - R and B IDs are below 16. Any ID at or above TRACKERS is stray alike.
  // - Request and R data are zero. The tasks cut the data array and line buffer RAMs, so
  //   written data is never read back.
  // - Requests and claims come from ports below 2^PORT_BITS, which behave alike, and the
  //   request IDs are zero, because an ID is only returned with the responses.
  logic           dist_req_valid;
  lgn_slice_req_t dist_req;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_claim;
  logic [NUM_PORTS-1:0] rsp_pop;
  logic [NUM_PORTS-1:0] rej_pop;
  logic           mem_r_valid;
  logic           mem_b_valid;
  logic           end_interval;
  logic           mt_valid;
  lgn_mt_cmd_t    mt_cmd;
  lgn_part_cfg_t  cfg;
  logic [15:0]    scrub_period;
  logic           cnt_valid;
  lgn_axi_r_t     mem_r;
  lgn_axi_b_t     mem_b;

  logic           ar_ready;
  logic           aw_ready;
  logic           w_ready;

  // Fixed traffic of LGN_FV_BUSY, driven after the sweep until the neighbours open
  logic                 script_req_valid;
  lgn_slice_req_t       script_req;
  logic [NUM_PORTS-1:0] script_rsp_pop;
  logic [NUM_PORTS-1:0] script_rej_pop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] script_claim;
  logic                 script_ready;
  logic                 script_r_valid;
  lgn_axi_r_t           script_r;
  logic                 script_b_valid;
  lgn_axi_b_t           script_b;
  lgn_part_cfg_t        script_cfg;
  logic                 script_end_interval;

  localparam int unsigned LINE_BITS = $clog2(SETS) + TAG_BITS;
  localparam int unsigned QUOTA_BITS = 5;
  localparam int unsigned ID_BITS = 4;

  always_comb begin
    dist_req_valid = dist_slice_req_valid_i;
    dist_req     = dist_slice_req_i;
    dist_claim   = dist_slice_claim_i;
    rsp_pop      = dist_slice_rsp_pop_i;
    rej_pop      = dist_slice_rej_pop_i;
    mem_r_valid  = mem_slice_r_valid_i;
    mem_b_valid  = mem_slice_b_valid_i;
    end_interval = regs_slice_end_interval_i;
    mt_valid     = regs_slice_mt_valid_i;
    mt_cmd       = regs_slice_mt_cmd_i;
    cfg          = regs_slice_cfg_i;
    scrub_period = regs_slice_scrub_period_i;
    cnt_valid    = regs_slice_cnt_valid_i;
    mem_r        = mem_slice_r_i;
    mem_b        = mem_slice_b_i;
`ifdef LGN_FV_LINES
    dist_req.req.addr[ADDR_W-1:OFFSET_W+LINE_BITS] = '0;
    dist_req.req.part[PART_W-1:PART_BITS] = '0;
    dist_req.req.rid = '0;
    dist_req.port[PORT_W-1:PORT_BITS] = '0;
    for (int port = 1 << PORT_BITS; port < NUM_PORTS; port++) begin
      dist_claim[port] = '0;
    end
    dist_req.req.data = '0;
    mt_cmd.line[LINE_ADDR_W-1:LINE_BITS] = '0;
    mt_cmd.part[PART_W-1:PART_BITS] = '0;
    cfg.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX);
    for (int part = 0; part < NUM_PARTS; part++) begin
      cfg.way_mask[part][NUM_WAYS-1:WAYS] = '0;
      cfg.quota[part][QUOTA_W-1:QUOTA_BITS] = '0;
      if (part >= (1 << PART_BITS)) begin
        cfg.way_mask[part] = '1;
        cfg.quota[part] = '1;
        cfg.stash_en[part] = 1'b0;
      end
    end
`ifdef LGN_FV_SCRUB
    scrub_period[15:4] = '0;
`else
    scrub_period = '0;
`endif
    cnt_valid = 1'b0;
    mem_r.id[AXI_ID_W-1:ID_BITS] = '0;
    mem_r.data = '0;
    mem_b.id[AXI_ID_W-1:ID_BITS] = '0;
`endif
    if (!open) begin
      dist_req_valid   = 1'b0;
      dist_claim       = '0;
      rsp_pop          = '0;
      rej_pop          = '0;
      mem_r_valid      = 1'b0;
      mem_b_valid      = 1'b0;
      cfg.aging_miss    = 1'b0;
      cfg.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
      cfg.way_mask      = '1;
      cfg.quota         = '1;
      cfg.stash_en      = '0;
      end_interval     = 1'b0;
      scrub_period     = '0;
      mt_valid         = 1'b0;
      cnt_valid        = 1'b0;
`ifdef LGN_FV_BUSY
      if (warm_q >= 7'(SWEEP_CYCLES)) begin
        dist_req_valid = script_req_valid;
        dist_req       = script_req;
        dist_claim     = script_claim;
        rsp_pop        = script_rsp_pop;
        rej_pop        = script_rej_pop;
        mem_r_valid    = script_r_valid;
        mem_r          = script_r;
        mem_b_valid    = script_b_valid;
        mem_b          = script_b;
        cfg            = script_cfg;
        end_interval   = script_end_interval;
      end
`endif
    end
`ifdef LGN_FV_BUSY
    if (open && fixed_mem) begin
      mem_r_valid = script_r_valid;
      mem_r       = script_r;
      mem_b_valid = script_b_valid;
      mem_b       = script_b;
    end
    if (open && fixed_regs) begin
      cfg          = script_cfg;
      end_interval = 1'b0;
      scrub_period = '0;
      mt_valid     = 1'b0;
      cnt_valid    = 1'b0;
    end
`endif
  end

`ifdef LGN_FV_BUSY
  assign ar_ready = open && !fixed_mem ? mem_slice_ar_ready_i : script_ready;
  assign aw_ready = open && !fixed_mem ? mem_slice_aw_ready_i : script_ready;
  assign w_ready  = open && !fixed_mem ? mem_slice_w_ready_i : script_ready;
`else
  assign ar_ready = mem_slice_ar_ready_i;
  assign aw_ready = mem_slice_aw_ready_i;
  assign w_ready  = mem_slice_w_ready_i;
`endif

  // SLICE
  logic                                            slice_dist_req_ready;
  logic           [NUM_PORTS-1:0]                  slice_dist_rsp_valid;
  lgn_rsp_t       [NUM_PORTS-1:0]                  slice_dist_rsp;
  logic           [NUM_PORTS-1:0]                  slice_dist_rej_valid;
  lgn_rej_t       [NUM_PORTS-1:0]                  slice_dist_rej;
  logic           [NUM_PORTS-1:0]                  slice_dist_rej_room;
  logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant;
  logic                                            slice_mem_ar_valid;
  lgn_axi_ax_t                                     slice_mem_ar;
  logic                                            slice_mem_aw_valid;
  lgn_axi_ax_t                                     slice_mem_aw;
  logic                                            slice_mem_w_valid;
  lgn_axi_w_t                                      slice_mem_w;
  logic                                            slice_mem_r_ready;
  logic                                            slice_mem_b_ready;
  logic                                            slice_regs_mt_done;
  logic                                            slice_regs_sweep_done;
  logic                                            slice_regs_cnt_valid;
  logic           [CNT_W-1:0]                      slice_regs_cnt_value;
  lgn_err_evt_t   [NUM_ERR_SRC-1:0]                slice_regs_err;

  lgn_slice #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_slice (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .dist_slice_req_valid_i   (dist_req_valid),
      .slice_dist_req_ready_o   (slice_dist_req_ready),
      .dist_slice_req_i         (dist_req),
      .slice_dist_rsp_valid_o   (slice_dist_rsp_valid),
      .slice_dist_rsp_o         (slice_dist_rsp),
      .dist_slice_rsp_pop_i     (rsp_pop),
      .slice_dist_rej_valid_o   (slice_dist_rej_valid),
      .slice_dist_rej_o         (slice_dist_rej),
      .dist_slice_rej_pop_i     (rej_pop),
      .slice_dist_rej_room_o    (slice_dist_rej_room),
      .slice_dist_grant_o       (slice_dist_grant),
      .dist_slice_claim_i       (dist_claim),
      .slice_mem_ar_valid_o     (slice_mem_ar_valid),
      .mem_slice_ar_ready_i     (ar_ready),
      .slice_mem_ar_o           (slice_mem_ar),
      .slice_mem_aw_valid_o     (slice_mem_aw_valid),
      .mem_slice_aw_ready_i     (aw_ready),
      .slice_mem_aw_o           (slice_mem_aw),
      .slice_mem_w_valid_o      (slice_mem_w_valid),
      .mem_slice_w_ready_i      (w_ready),
      .slice_mem_w_o            (slice_mem_w),
      .mem_slice_r_valid_i      (mem_r_valid),
      .slice_mem_r_ready_o      (slice_mem_r_ready),
      .mem_slice_r_i            (mem_r),
      .mem_slice_b_valid_i      (mem_b_valid),
      .slice_mem_b_ready_o      (slice_mem_b_ready),
      .mem_slice_b_i            (mem_b),
      .regs_slice_cfg_i         (cfg),
      .regs_slice_end_interval_i(end_interval),
      .regs_slice_scrub_period_i(scrub_period),
      .regs_slice_mt_valid_i    (mt_valid),
      .regs_slice_mt_cmd_i      (mt_cmd),
      .slice_regs_mt_done_o     (slice_regs_mt_done),
      .slice_regs_sweep_done_o  (slice_regs_sweep_done),
      .regs_slice_cnt_valid_i   (cnt_valid),
      .regs_slice_cnt_req_i     (regs_slice_cnt_req_i),
      .slice_regs_cnt_valid_o   (slice_regs_cnt_valid),
      .slice_regs_cnt_value_o   (slice_regs_cnt_value),
      .slice_regs_err_o         (slice_regs_err)
  );

  // FEW REQUESTS
  // With LGN_FV_FEW_REQUESTS the distributor sends at most FREE_HEADERS request headers
  // once the neighbours open. Their content, timing, claims and pops stay free.
`ifdef LGN_FV_FEW_REQUESTS
  logic       free_second_q;
  logic [3:0] free_headers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_second_q  <= 1'b0;
      free_headers_q <= '0;
    end else if (open && dist_req_valid && slice_dist_req_ready) begin
      free_second_q <= !free_second_q && !dist_req.req.last;
      if (!free_second_q) begin
        free_headers_q <= free_headers_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (open && free_headers_q == 4'(FREE_HEADERS) && !free_second_q) begin
      assume (!dist_req_valid);
    end
  end
`endif

  // FIXED TRAFFIC
`ifdef LGN_FV_BUSY
  lgn_slice_script_fv #(
      .SETS (SETS),
      .FIRST(SWEEP_CYCLES)
  ) u_script (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (script_cycle),
      .req_valid_o(script_req_valid),
      .req_ready_i(slice_dist_req_ready),
      .req_o      (script_req),
      .rsp_valid_i(slice_dist_rsp_valid),
      .rsp_i      (slice_dist_rsp),
      .rsp_pop_o  (script_rsp_pop),
      .rej_valid_i(slice_dist_rej_valid),
      .rej_pop_o  (script_rej_pop),
      .rej_room_i (slice_dist_rej_room),
      .claim_o    (script_claim),
      .ar_valid_i (slice_mem_ar_valid && (!open || fixed_mem)),
      .ar_i       (slice_mem_ar),
      .aw_valid_i (slice_mem_aw_valid && (!open || fixed_mem)),
      .aw_i       (slice_mem_aw),
      .w_valid_i  (slice_mem_w_valid && (!open || fixed_mem)),
      .w_i        (slice_mem_w),
      .ready_o    (script_ready),
      .r_valid_o  (script_r_valid),
      .r_ready_i  (slice_mem_r_ready),
      .r_o        (script_r),
      .b_valid_o  (script_b_valid),
      .b_ready_i  (slice_mem_b_ready),
      .b_o        (script_b),
      .cfg_o      (script_cfg),
      .end_interval_o(script_end_interval)
  );
`else
  assign script_req_valid = 1'b0;
  assign script_req       = '0;
  assign script_rsp_pop   = '0;
  assign script_rej_pop   = '0;
  assign script_claim     = '0;
  assign script_ready     = 1'b0;
  assign script_r_valid   = 1'b0;
  assign script_r         = '0;
  assign script_b_valid   = 1'b0;
  assign script_b         = '0;
  assign script_cfg       = '0;
  assign script_end_interval = 1'b0;
`endif

  // NEIGHBOURS
  lgn_slice_env_fv #(
      .WAYS(WAYS)
  ) u_env (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .script_i                 (!open),
      .dist_slice_req_valid_i   (dist_req_valid),
      .slice_dist_req_ready_o   (slice_dist_req_ready),
      .dist_slice_req_i         (dist_req),
      .slice_dist_rsp_valid_o   (slice_dist_rsp_valid),
      .slice_dist_rsp_o         (slice_dist_rsp),
      .dist_slice_rsp_pop_i     (rsp_pop),
      .slice_dist_rej_valid_o   (slice_dist_rej_valid),
      .dist_slice_rej_pop_i     (rej_pop),
      .slice_dist_rej_room_o    (slice_dist_rej_room),
      .dist_slice_claim_i       (dist_claim),
      .slice_mem_r_ready_o      (slice_mem_r_ready),
      .mem_slice_r_valid_i      (mem_r_valid),
      .mem_slice_r_i            (mem_r),
      .slice_mem_b_ready_o      (slice_mem_b_ready),
      .mem_slice_b_valid_i      (mem_b_valid),
      .mem_slice_b_i            (mem_b),
      .regs_slice_cfg_i         (cfg),
      .regs_slice_end_interval_i(end_interval),
      .regs_slice_mt_valid_i    (mt_valid),
      .regs_slice_mt_cmd_i      (mt_cmd),
      .slice_regs_mt_done_o     (slice_regs_mt_done),
      .slice_regs_sweep_done_o  (slice_regs_sweep_done),
      .regs_slice_cnt_valid_i   (cnt_valid),
      .regs_slice_cnt_req_i     (regs_slice_cnt_req_i),
      .slice_regs_cnt_valid_o   (slice_regs_cnt_valid)
  );

  // SYMBOLIC START
  // With LGN_FV_START the script frees the tag and replacement RAMs and the occupancy
  // counters after the warm cycles. They are assumed in the first open cycle to hold what
  // an idle slice can hold, as lgn_slice_start_chk asserts at every idle point in
  // simulation. Every other flop keeps its value after the sweep, so the trackers, queues
  // and pipelines start empty and the quotas at their reset value.
  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - $clog2(SETS);
  localparam int unsigned TAG_CODE_W = STORED_TAG_W + 2 + PART_W + 7;
  localparam int unsigned RECENCY_W = NUM_PARTS * PART_W;
  localparam int unsigned REPL_ROW_W = WAYS * (2 + PART_W + HG_W) + RECENCY_W + RECENCY_W / 16;

  logic [WAYS*TAG_CODE_W-1:0] start_tag_rows [SETS];
  logic [    REPL_ROW_W-1:0]  start_repl_rows[SETS];

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      start_tag_rows[set]  = u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q[set];
      start_repl_rows[set] = u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q[set];
    end
  end

`ifdef LGN_FV_START
  logic opened_q = 1'b0;

  always_ff @(posedge clk_i) opened_q <= open;

  lgn_slice_start_chk #(
      .SETS   (SETS),
      .WAYS   (WAYS),
      .ASSUME (1'b1)
  ) u_start (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .idle     (open && !opened_q),
      .array_err(1'b0),
      .tag_rows (start_tag_rows),
      .repl_rows(start_repl_rows),
      .occ      (u_slice.u_tag_pipe.u_repl.u_part.occ_q)
  );

  // Stored lines use the narrowed tags and partitions of the stimulus, so they can hit
`ifdef LGN_FV_LINES
  always_comb begin
    if (open && !opened_q) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          assume (start_tag_rows[set][way*TAG_CODE_W+TAG_BITS+:STORED_TAG_W-TAG_BITS] == '0);
          assume (start_tag_rows[set][way*TAG_CODE_W+STORED_TAG_W+PART_BITS+:PART_W-PART_BITS] ==
                  '0);
        end
      end
    end
  end
`endif
`endif

  // IDLE POINTS
  // The busy slice tasks check the start predicates at every idle point of the fixed
  // traffic and of the bound. Formal flips no bit, so no array error stops the checks.
`ifdef LGN_FV_BUSY
`ifdef LGN_FV_OWN
  lgn_slice_start_chk #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_idle (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .idle     (slice_regs_sweep_done && (&u_slice.u_tracker.free) &&
                 !u_slice.u_tag_pipe.req_q.valid && !u_slice.u_tag_pipe.s1_q.valid &&
                 !u_slice.u_tag_pipe.s2_q.valid && !u_slice.u_tag_pipe.s3_q.valid &&
                 !u_slice.u_tag_pipe.s4_q.valid && !u_slice.u_tag_pipe.result_q.valid &&
                 !u_slice.u_tag_pipe.u_repl.write1_q.valid &&
                 u_slice.u_tag_pipe.u_repl.u_part.occ_delta_q == '0),
      .array_err(1'b0),
      .tag_rows (start_tag_rows),
      .repl_rows(start_repl_rows),
      .occ      (u_slice.u_tag_pipe.u_repl.u_part.occ_q)
  );
`endif
`endif

  // The sweep has ended when the neighbours open
`ifdef LGN_FV_WARM
  always_ff @(posedge clk_i) begin
    if (open) begin
      assert (slice_regs_sweep_done);
    end
  end
`endif

endmodule
