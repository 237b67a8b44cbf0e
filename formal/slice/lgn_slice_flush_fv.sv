// One small slice with a narrowed requester and a memory that follows one byte of one line.
module lgn_slice_flush_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS     = 4,
    parameter int unsigned WAYS     = 4,
    parameter int unsigned TRACKERS = 9,
    parameter int unsigned TAG_BITS = 1,  // free low tag bits of requests
    parameter int unsigned ID_BITS  = 4   // free low bits of R and B IDs
) (
    input logic clk_i,

    // REQUESTER
    input logic           dist_slice_req_valid_i,
    input lgn_slice_req_t dist_slice_req_i,

    // AXI4 MEMORY
    input logic       mem_slice_r_valid_i,
    input lgn_axi_r_t mem_slice_r_i,
    input logic       mem_slice_b_valid_i,
    input lgn_axi_b_t mem_slice_b_i,

    // REGISTERS
    input logic regs_slice_mt_valid_i
);

  localparam int unsigned LINE_BITS = $clog2(SETS) + TAG_BITS;
  localparam int unsigned WARM_CYCLES = 12;

  // RESET
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // WARM START
  // The neighbours stay idle for the reset sweep and its settling. The script simulates
  // these cycles, so the bound counts cycles of traffic only.
  logic [3:0] warm_q = '0;
  logic       open;

  always_ff @(posedge clk_i) begin
    if (warm_q != 4'(WARM_CYCLES)) begin
      warm_q <= warm_q + 4'd1;
    end
  end

  assign open = warm_q == 4'(WARM_CYCLES);

  // NARROWED STIMULUS
  // Each restriction is given with its reason in the verification plan. Fields are tied
  // here rather than assumed, so that the constants fold away before the solver runs.
  logic                           env_second;
  logic           [ OFFSET_W-1:0] env_offset;
  logic           [   DATA_W-1:0] lane_mask;
  logic                           env_aw_ready;
  logic                           env_w_ready;
  logic                           dist_req_valid;
  lgn_slice_req_t                 dist_req;
  logic           [NUM_PORTS-1:0] rsp_pop;
  logic                           mem_r_valid;
  lgn_axi_r_t                     mem_r;
  logic                           mem_b_valid;
  lgn_axi_b_t                     mem_b;
  logic                           mt_valid;
  lgn_mt_cmd_t                    mt_cmd;
  lgn_part_cfg_t                  cfg;
  lgn_cnt_req_t                   cnt_req;

  logic                           slice_dist_req_ready;
  logic           [NUM_PORTS-1:0] slice_dist_rsp_valid;

  assign lane_mask = DATA_W'(8'hFF) << (8 * env_offset[OFFSET_W-2:0]);

  always_comb begin
    dist_req = dist_slice_req_i;
    dist_req.req.data = dist_slice_req_i.req.data & lane_mask;
    dist_req.port = '0;
    dist_req.req.addr[ADDR_W-1:OFFSET_W+LINE_BITS] = '0;
    dist_req.req.opcode[OPC_W-1:1] = '0;
    dist_req.req.part = '0;
    dist_req.req.rid = '0;
    dist_req.req.credited = 1'b0;
    dist_req.req.poison = 1'b0;
    dist_req.decode = decode_of_header(dist_req.req.addr[OFFSET_W-1:0], dist_req.req.len,
                                       dist_req.req.opcode, dist_req.req.part);
    dist_req.req.last = env_second || !dist_req.decode.two_beats;
    dist_req_valid = dist_slice_req_valid_i && open;

    rsp_pop = slice_dist_rsp_valid;

    mem_r = mem_slice_r_i;
    mem_r.data = mem_slice_r_i.data & lane_mask;
    mem_r.id[AXI_ID_W-1:ID_BITS] = '0;
    mem_r.resp = AXI_RESP_OKAY;
    mem_r.user = 1'b0;
    mem_r_valid = mem_slice_r_valid_i && open;
    mem_b = mem_slice_b_i;
    mem_b.id[AXI_ID_W-1:ID_BITS] = '0;
    mem_b.resp = AXI_RESP_OKAY;
    mem_b_valid = mem_slice_b_valid_i && open;

    mt_valid = regs_slice_mt_valid_i && open;
    mt_cmd = '0;
    mt_cmd.op = MT_OP_CLEAN;
    mt_cmd.scope = MT_SCOPE_ALL;

    cfg = '0;
    cfg.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
    cfg.way_mask = '1;
    cfg.quota = '1;
    cnt_req = '0;
  end

  // SLICE
  lgn_rsp_t     [  NUM_PORTS-1:0]                  slice_dist_rsp;
  logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant;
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
  logic         [      CNT_W-1:0]                  slice_regs_cnt_value;
  lgn_err_evt_t [NUM_ERR_SRC-1:0]                  slice_regs_err;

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
      .slice_dist_grant_o       (slice_dist_grant),
      .slice_mem_ar_valid_o     (slice_mem_ar_valid),
      .mem_slice_ar_ready_i     (1'b1),
      .slice_mem_ar_o           (slice_mem_ar),
      .slice_mem_aw_valid_o     (slice_mem_aw_valid),
      .mem_slice_aw_ready_i     (env_aw_ready),
      .slice_mem_aw_o           (slice_mem_aw),
      .slice_mem_w_valid_o      (slice_mem_w_valid),
      .mem_slice_w_ready_i      (env_w_ready),
      .slice_mem_w_o            (slice_mem_w),
      .mem_slice_r_valid_i      (mem_r_valid),
      .slice_mem_r_ready_o      (slice_mem_r_ready),
      .mem_slice_r_i            (mem_r),
      .mem_slice_b_valid_i      (mem_b_valid),
      .slice_mem_b_ready_o      (slice_mem_b_ready),
      .mem_slice_b_i            (mem_b),
      .regs_slice_cfg_i         (cfg),
      .regs_slice_end_interval_i(1'b0),
      .regs_slice_scrub_period_i(16'd0),
      .regs_slice_mt_valid_i    (mt_valid),
      .regs_slice_mt_cmd_i      (mt_cmd),
      .slice_regs_mt_done_o     (slice_regs_mt_done),
      .slice_regs_sweep_done_o  (slice_regs_sweep_done),
      .regs_slice_cnt_valid_i   (1'b0),
      .regs_slice_cnt_req_i     (cnt_req),
      .slice_regs_cnt_valid_o   (slice_regs_cnt_valid),
      .slice_regs_cnt_value_o   (slice_regs_cnt_value),
      .slice_regs_err_o         (slice_regs_err)
  );

  // NEIGHBOURS AND CHECKS
  lgn_slice_flush_env_fv #(
      .LINE_BITS(LINE_BITS),
      .ID_BITS  (ID_BITS)
  ) u_env (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .dist_slice_req_valid_i (dist_req_valid),
      .slice_dist_req_ready_i (slice_dist_req_ready),
      .dist_slice_req_i       (dist_req),
      .env_second_o           (env_second),
      .env_offset_o           (env_offset),
      .slice_dist_rsp_valid_i (slice_dist_rsp_valid[0]),
      .slice_dist_rsp_i       (slice_dist_rsp[0]),
      .slice_mem_ar_valid_i   (slice_mem_ar_valid),
      .slice_mem_ar_i         (slice_mem_ar),
      .slice_mem_aw_valid_i   (slice_mem_aw_valid),
      .slice_mem_aw_i         (slice_mem_aw),
      .mem_slice_aw_ready_o   (env_aw_ready),
      .slice_mem_w_valid_i    (slice_mem_w_valid),
      .slice_mem_w_i          (slice_mem_w),
      .mem_slice_w_ready_o    (env_w_ready),
      .mem_slice_r_valid_i    (mem_r_valid),
      .slice_mem_r_ready_i    (slice_mem_r_ready),
      .mem_slice_r_i          (mem_r),
      .mem_slice_b_valid_i    (mem_b_valid),
      .slice_mem_b_ready_i    (slice_mem_b_ready),
      .mem_slice_b_i          (mem_b),
      .regs_slice_mt_valid_i  (mt_valid),
      .slice_regs_mt_done_i   (slice_regs_mt_done),
      .slice_regs_sweep_done_i(slice_regs_sweep_done)
  );

  // The sweep has ended when the neighbours open
  always_ff @(posedge clk_i) begin
    if (open) begin
      assert (slice_regs_sweep_done);
    end
  end

endmodule
