// Shared last-level cache: eight slices behind one distributor, with APB4 registers.
module lgn_llc
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned WAYS = NUM_WAYS,
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUESTER PORTS
    input  logic     [NUM_PORTS-1:0]              port_llc_req_valid_i,
    output logic     [NUM_PORTS-1:0]              llc_port_req_ready_o,
    input  lgn_req_t [NUM_PORTS-1:0]              port_llc_req_i,
    output logic     [NUM_PORTS-1:0]              llc_port_rsp_valid_o,
    input  logic     [NUM_PORTS-1:0]              port_llc_rsp_ready_i,
    output lgn_rsp_t [NUM_PORTS-1:0]              llc_port_rsp_o,
    output logic     [NUM_PORTS-1:0][GRANT_W-1:0] llc_port_grant_o,

    // AXI4 MASTERS
    output logic        [NUM_SLICES-1:0] llc_mem_ar_valid_o,
    input  logic        [NUM_SLICES-1:0] mem_llc_ar_ready_i,
    output lgn_axi_ax_t [NUM_SLICES-1:0] llc_mem_ar_o,
    output logic        [NUM_SLICES-1:0] llc_mem_aw_valid_o,
    input  logic        [NUM_SLICES-1:0] mem_llc_aw_ready_i,
    output lgn_axi_ax_t [NUM_SLICES-1:0] llc_mem_aw_o,
    output logic        [NUM_SLICES-1:0] llc_mem_w_valid_o,
    input  logic        [NUM_SLICES-1:0] mem_llc_w_ready_i,
    output lgn_axi_w_t  [NUM_SLICES-1:0] llc_mem_w_o,
    input  logic        [NUM_SLICES-1:0] mem_llc_r_valid_i,
    output logic        [NUM_SLICES-1:0] llc_mem_r_ready_o,
    input  lgn_axi_r_t  [NUM_SLICES-1:0] mem_llc_r_i,
    input  logic        [NUM_SLICES-1:0] mem_llc_b_valid_i,
    output logic        [NUM_SLICES-1:0] llc_mem_b_ready_o,
    input  lgn_axi_b_t  [NUM_SLICES-1:0] mem_llc_b_i,

    // APB4 SLAVE
    input  logic                  apb_llc_psel_i,
    input  logic                  apb_llc_penable_i,
    input  logic                  apb_llc_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_llc_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_llc_pwdata_i,
    input  logic [           3:0] apb_llc_pstrb_i,
    input  logic [           2:0] apb_llc_pprot_i,
    output logic                  llc_apb_pready_o,
    output logic [APB_DATA_W-1:0] llc_apb_prdata_o,
    output logic                  llc_apb_pslverr_o,

    // INTERRUPTS
    output logic llc_irq_error_o,
    output logic llc_irq_maint_o
);

  // SIZE LIMITS
  if (size_problem(SETS, WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(SETS, WAYS, TRACKERS));
  end

  logic                                                              rst_sync_n;

  // DISTRIBUTOR TO SLICES
  logic           [NUM_SLICES-1:0]                                   dist_slice_req_valid;
  logic           [NUM_SLICES-1:0]                                   slice_dist_req_ready;
  lgn_slice_req_t [NUM_SLICES-1:0]                                   dist_slice_req;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  slice_dist_rsp_valid;
  lgn_rsp_t       [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  slice_dist_rsp;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  dist_slice_rsp_pop;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  slice_dist_rej_valid;
  lgn_rej_t       [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  slice_dist_rej;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  dist_slice_rej_pop;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0]                  slice_dist_rej_room;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant;
  logic           [NUM_SLICES-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim;

  // REGISTERS TO SLICES
  lgn_part_cfg_t                                                     regs_slice_cfg;
  logic                                                              regs_slice_end_interval;
  logic           [          15:0]                                   regs_slice_scrub_period;
  logic           [NUM_SLICES-1:0]                                   regs_slice_mt_valid;
  lgn_mt_cmd_t                                                       regs_slice_mt_cmd;
  logic           [NUM_SLICES-1:0]                                   slice_regs_mt_done;
  logic           [NUM_SLICES-1:0]                                   slice_regs_sweep_done;
  logic           [NUM_SLICES-1:0]                                   regs_slice_cnt_valid;
  lgn_cnt_req_t                                                      regs_slice_cnt_req;
  logic           [NUM_SLICES-1:0]                                   slice_regs_cnt_valid;
  logic           [NUM_SLICES-1:0][      CNT_W-1:0]                  slice_regs_cnt_value;
  lgn_err_evt_t   [NUM_SLICES-1:0][NUM_ERR_SRC-1:0]                  slice_regs_err;

  // RESET
  lgn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // DISTRIBUTOR
  lgn_dist u_dist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .port_dist_req_valid_i  (port_llc_req_valid_i),
      .dist_port_req_ready_o  (llc_port_req_ready_o),
      .port_dist_req_i        (port_llc_req_i),
      .dist_port_rsp_valid_o  (llc_port_rsp_valid_o),
      .port_dist_rsp_ready_i  (port_llc_rsp_ready_i),
      .dist_port_rsp_o        (llc_port_rsp_o),
      .dist_port_grant_o      (llc_port_grant_o),
      .dist_slice_req_valid_o (dist_slice_req_valid),
      .slice_dist_req_ready_i (slice_dist_req_ready),
      .dist_slice_req_o       (dist_slice_req),
      .slice_dist_rsp_valid_i (slice_dist_rsp_valid),
      .slice_dist_rsp_i       (slice_dist_rsp),
      .dist_slice_rsp_pop_o   (dist_slice_rsp_pop),
      .slice_dist_rej_valid_i (slice_dist_rej_valid),
      .slice_dist_rej_i       (slice_dist_rej),
      .dist_slice_rej_pop_o   (dist_slice_rej_pop),
      .slice_dist_rej_room_i  (slice_dist_rej_room),
      .slice_dist_grant_i     (slice_dist_grant),
      .dist_slice_claim_o     (dist_slice_claim),
      .slice_dist_sweep_done_i(slice_regs_sweep_done)
  );

  // REGISTERS
  lgn_regs #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .apb_regs_psel_i          (apb_llc_psel_i),
      .apb_regs_penable_i       (apb_llc_penable_i),
      .apb_regs_pwrite_i        (apb_llc_pwrite_i),
      .apb_regs_paddr_i         (apb_llc_paddr_i),
      .apb_regs_pwdata_i        (apb_llc_pwdata_i),
      .apb_regs_pstrb_i         (apb_llc_pstrb_i),
      .apb_regs_pprot_i         (apb_llc_pprot_i),
      .regs_apb_pready_o        (llc_apb_pready_o),
      .regs_apb_prdata_o        (llc_apb_prdata_o),
      .regs_apb_pslverr_o       (llc_apb_pslverr_o),
      .regs_slice_cfg_o         (regs_slice_cfg),
      .regs_slice_end_interval_o(regs_slice_end_interval),
      .regs_slice_scrub_period_o(regs_slice_scrub_period),
      .regs_slice_mt_valid_o    (regs_slice_mt_valid),
      .regs_slice_mt_cmd_o      (regs_slice_mt_cmd),
      .slice_regs_mt_done_i     (slice_regs_mt_done),
      .slice_regs_sweep_done_i  (slice_regs_sweep_done),
      .regs_slice_cnt_valid_o   (regs_slice_cnt_valid),
      .regs_slice_cnt_req_o     (regs_slice_cnt_req),
      .slice_regs_cnt_valid_i   (slice_regs_cnt_valid),
      .slice_regs_cnt_value_i   (slice_regs_cnt_value),
      .slice_regs_err_i         (slice_regs_err),
      .regs_irq_error_o         (llc_irq_error_o),
      .regs_irq_maint_o         (llc_irq_maint_o)
  );

  // SLICES
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    lgn_slice #(
        .SETS    (SETS),
        .WAYS    (WAYS),
        .TRACKERS(TRACKERS)
    ) u_slice (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_sync_n),
        .dist_slice_req_valid_i   (dist_slice_req_valid[slice]),
        .slice_dist_req_ready_o   (slice_dist_req_ready[slice]),
        .dist_slice_req_i         (dist_slice_req[slice]),
        .slice_dist_rsp_valid_o   (slice_dist_rsp_valid[slice]),
        .slice_dist_rsp_o         (slice_dist_rsp[slice]),
        .dist_slice_rsp_pop_i     (dist_slice_rsp_pop[slice]),
        .slice_dist_rej_valid_o   (slice_dist_rej_valid[slice]),
        .slice_dist_rej_o         (slice_dist_rej[slice]),
        .dist_slice_rej_pop_i     (dist_slice_rej_pop[slice]),
        .slice_dist_rej_room_o    (slice_dist_rej_room[slice]),
        .slice_dist_grant_o       (slice_dist_grant[slice]),
        .dist_slice_claim_i       (dist_slice_claim[slice]),
        .slice_mem_ar_valid_o     (llc_mem_ar_valid_o[slice]),
        .mem_slice_ar_ready_i     (mem_llc_ar_ready_i[slice]),
        .slice_mem_ar_o           (llc_mem_ar_o[slice]),
        .slice_mem_aw_valid_o     (llc_mem_aw_valid_o[slice]),
        .mem_slice_aw_ready_i     (mem_llc_aw_ready_i[slice]),
        .slice_mem_aw_o           (llc_mem_aw_o[slice]),
        .slice_mem_w_valid_o      (llc_mem_w_valid_o[slice]),
        .mem_slice_w_ready_i      (mem_llc_w_ready_i[slice]),
        .slice_mem_w_o            (llc_mem_w_o[slice]),
        .mem_slice_r_valid_i      (mem_llc_r_valid_i[slice]),
        .slice_mem_r_ready_o      (llc_mem_r_ready_o[slice]),
        .mem_slice_r_i            (mem_llc_r_i[slice]),
        .mem_slice_b_valid_i      (mem_llc_b_valid_i[slice]),
        .slice_mem_b_ready_o      (llc_mem_b_ready_o[slice]),
        .mem_slice_b_i            (mem_llc_b_i[slice]),
        .regs_slice_cfg_i         (regs_slice_cfg),
        .regs_slice_end_interval_i(regs_slice_end_interval),
        .regs_slice_scrub_period_i(regs_slice_scrub_period),
        .regs_slice_mt_valid_i    (regs_slice_mt_valid[slice]),
        .regs_slice_mt_cmd_i      (regs_slice_mt_cmd),
        .slice_regs_mt_done_o     (slice_regs_mt_done[slice]),
        .slice_regs_sweep_done_o  (slice_regs_sweep_done[slice]),
        .regs_slice_cnt_valid_i   (regs_slice_cnt_valid[slice]),
        .regs_slice_cnt_req_i     (regs_slice_cnt_req),
        .slice_regs_cnt_valid_o   (slice_regs_cnt_valid[slice]),
        .slice_regs_cnt_value_o   (slice_regs_cnt_value[slice]),
        .slice_regs_err_o         (slice_regs_err[slice])
    );
  end

endmodule
