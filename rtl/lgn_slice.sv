// One cache slice: ingress, tag pipeline, trackers, data array, line buffer, AXI master.
module lgn_slice
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    parameter int unsigned WAYS = NUM_WAYS,
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // DISTRIBUTOR
    input  logic                                            dist_slice_req_valid_i,
    output logic                                            slice_dist_req_ready_o,
    input  lgn_slice_req_t                                  dist_slice_req_i,
    output logic           [NUM_PORTS-1:0]                  slice_dist_rsp_valid_o,
    output lgn_rsp_t       [NUM_PORTS-1:0]                  slice_dist_rsp_o,
    input  logic           [NUM_PORTS-1:0]                  dist_slice_rsp_pop_i,
    output logic           [NUM_PORTS-1:0]                  slice_dist_rej_valid_o,
    output lgn_rej_t       [NUM_PORTS-1:0]                  slice_dist_rej_o,
    input  logic           [NUM_PORTS-1:0]                  dist_slice_rej_pop_i,
    output logic           [NUM_PORTS-1:0]                  slice_dist_rej_room_o,
    output logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant_o,
    input  logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_i,

    // AXI4 MASTER
    output logic        slice_mem_ar_valid_o,
    input  logic        mem_slice_ar_ready_i,
    output lgn_axi_ax_t slice_mem_ar_o,
    output logic        slice_mem_aw_valid_o,
    input  logic        mem_slice_aw_ready_i,
    output lgn_axi_ax_t slice_mem_aw_o,
    output logic        slice_mem_w_valid_o,
    input  logic        mem_slice_w_ready_i,
    output lgn_axi_w_t  slice_mem_w_o,
    input  logic        mem_slice_r_valid_i,
    output logic        slice_mem_r_ready_o,
    input  lgn_axi_r_t  mem_slice_r_i,
    input  logic        mem_slice_b_valid_i,
    output logic        slice_mem_b_ready_o,
    input  lgn_axi_b_t  mem_slice_b_i,

    // REGISTERS
    input  lgn_part_cfg_t                   regs_slice_cfg_i,
    input  logic                            regs_slice_end_interval_i,
    input  logic          [           15:0] regs_slice_scrub_period_i,
    input  logic                            regs_slice_mt_valid_i,
    input  lgn_mt_cmd_t                     regs_slice_mt_cmd_i,
    output logic                            slice_regs_mt_done_o,
    output logic                            slice_regs_sweep_done_o,
    input  logic                            regs_slice_cnt_valid_i,
    input  lgn_cnt_req_t                    regs_slice_cnt_req_i,
    output logic                            slice_regs_cnt_valid_o,
    output logic          [      CNT_W-1:0] slice_regs_cnt_value_o,
    output lgn_err_evt_t  [NUM_ERR_SRC-1:0] slice_regs_err_o
);

  // SIZE LIMITS
  if (size_problem(SETS, WAYS, TRACKERS) != "") begin : g_size_check
    $error("%s", size_problem(SETS, WAYS, TRACKERS));
  end

  // INGRESS
  logic                                           ing_trk_alloc_valid;
  logic              [      TRK_W-1:0]            ing_trk_alloc_trk;
  lgn_trk_attr_t                                  ing_trk_alloc_attr;
  logic                                           ing_lbuf_alloc_valid;
  logic              [      TRK_W-1:0]            ing_lbuf_alloc_trk;
  logic                                           ing_lbuf_wr_valid;
  lgn_lbuf_wr_t                                   ing_lbuf_wr;
  logic              [NUM_CLASSES-1:0]            ing_tp_head_valid;
  logic              [NUM_CLASSES-1:0][TRK_W-1:0] ing_tp_head_trk;
  logic              [NUM_CLASSES-1:0]            tp_ing_head_pop;
  logic                                           ing_mt_alloc_gnt;
  logic              [      TRK_W-1:0]            ing_mt_alloc_trk;

  // TRACKERS
  logic              [   TRACKERS-1:0]            trk_ing_free;
  logic              [        TRK_W:0]            trk_ing_busy_read;
  logic              [        TRK_W:0]            trk_ing_busy_write;
  logic              [        TRK_W:0]            trk_ing_busy_maint;
  logic                                           trk_tp_wake_valid;
  logic              [      TRK_W-1:0]            trk_tp_wake_trk;
  lgn_tp_op_e                                     trk_tp_wake_op;
  lgn_trk_attr_t                                  trk_tp_wake_attr;
  logic                                           tp_trk_wake_pop;
  logic              [      TRK_W-1:0]            tp_trk_attr_trk;
  lgn_trk_attr_t                                  trk_tp_attr;
  logic              [      TRK_W-1:0]            tp_trk_repair_trk;
  lgn_trk_attr_t                                  trk_tp_repair_attr;
  logic                                           tp_trk_cam_valid;
  logic              [LINE_ADDR_W-1:0]            tp_trk_cam_line;
  logic              [      TRK_W-1:0]            tp_trk_cam_trk;
  lgn_cam_rsp_t                                   trk_tp_cam;
  logic              [LINE_ADDR_W-1:0]            tp_trk_busy_line;
  logic              [   NUM_WAYS-1:0]            trk_tp_busy_ways;
  logic              [   NUM_WAYS-1:0][TRK_W-1:0] trk_tp_busy_trk;
  logic                                           trk_axi_rd_valid;
  logic                                           axi_trk_rd_ready;
  lgn_mem_rd_t                                    trk_axi_rd;
  logic                                           trk_axi_wr_valid;
  logic                                           axi_trk_wr_ready;
  lgn_mem_wr_t                                    trk_axi_wr;
  logic              [   PARITIES-1:0]            trk_da_req_valid;
  logic              [   PARITIES-1:0]            da_trk_req_ready;
  lgn_da_req_t       [   PARITIES-1:0]            trk_da_req;
  logic                                           trk_tp_withhold;
  logic                                           trk_lbuf_rsp_valid;
  logic                                           lbuf_trk_rsp_ready;
  lgn_lbuf_rsp_req_t                              trk_lbuf_rsp;
  logic                                           trk_rsp_valid;
  logic                                           rsp_trk_ready;
  lgn_slice_rsp_t                                 trk_rsp;
  logic              [   TRACKERS-1:0]            trk_mt_wr_pending;
  logic                                           trk_mt_out_valid;
  lgn_tp_out_t                                    trk_mt_out;
  logic              [   TRACKERS-1:0]            trk_mt_alloc_busy;

  // TAG PIPELINE
  logic                                           tp_out_valid;
  lgn_tp_out_t                                    tp_out;
  logic              [LINE_ADDR_W-1:0]            tp_trk_look_line;
  logic              [      TRK_W-1:0]            tp_trk_vic_link;
  logic                                           tp_da_req_valid;
  lgn_da_req_t                                    tp_da_req;
  logic              [  NUM_BANKS-1:0]            tp_da_claim_banks;
  logic                                           tp_da_claim_write;
  logic                                           tp_rsp_rsv_valid;
  logic              [     PORT_W-1:0]            tp_rsp_rsv_port;
  logic                                           tp_rsp_rel_valid;
  logic              [     PORT_W-1:0]            tp_rsp_rel_port;
  logic              [            1:0]            tp_rsp_rel_count;
  logic                                           tp_mt_req_ready;

  // DATA ARRAY
  logic                                           da_tp_full;
  logic                                           da_lbuf_rd_valid;
  logic                                           lbuf_da_rd_ready;
  lgn_lbuf_rd_t                                   da_lbuf_rd;
  logic                                           lbuf_da_rd_valid;
  lgn_lbuf_beat_t                                 lbuf_da_rd;
  logic                                           da_lbuf_vic_valid;
  lgn_vic_beat_t                                  da_lbuf_vic;
  logic                                           da_rsp_valid;
  lgn_slice_rsp_t                                 da_rsp;
  logic              [  NUM_BANKS-1:0]            da_trk_done_valid;
  lgn_da_done_t      [  NUM_BANKS-1:0]            da_trk_done;
  logic                                           da_mt_req_ready;
  logic                                           da_mt_done_valid;

  // LINE BUFFER
  logic                                           lbuf_trk_fill_done_valid;
  lgn_mem_done_t                                  lbuf_trk_fill_done;
  logic                                           lbuf_trk_vic_done_valid;
  logic              [      TRK_W-1:0]            lbuf_trk_vic_done_trk;
  logic                                           lbuf_axi_fill_ready;
  logic                                           lbuf_axi_rd_ready;
  logic                                           lbuf_axi_rd_valid;
  lgn_lbuf_beat_t                                 lbuf_axi_rd;
  logic                                           lbuf_rsp_valid;
  logic                                           rsp_lbuf_ready;
  lgn_slice_rsp_t                                 lbuf_rsp;
  logic                                           lbuf_trk_rsp_done_valid;
  logic              [      TRK_W-1:0]            lbuf_trk_rsp_done_trk;

  // AXI MASTER
  logic                                           axi_lbuf_rd_valid;
  lgn_lbuf_rd_t                                   axi_lbuf_rd;
  logic                                           axi_lbuf_rd_ready;
  logic                                           axi_lbuf_fill_valid;
  lgn_fill_beat_t                                 axi_lbuf_fill;
  logic                                           axi_trk_bdone_valid;
  lgn_mem_done_t                                  axi_trk_bdone;

  // SLICE RESPONSE
  logic              [  NUM_PORTS-1:0]            rsp_tp_can_rsv;

  // MAINTENANCE
  logic                                           mt_sweep_done;
  logic                                           mt_tp_req_valid;
  lgn_mt_req_t                                    mt_tp_req;
  logic                                           mt_ing_alloc_req;
  lgn_trk_attr_t                                  mt_ing_alloc_attr;
  logic                                           mt_da_req_valid;
  lgn_da_req_t                                    mt_da_req;
  logic              [  NUM_PARTS-1:0]            tp_mt_over_quota;

  assign slice_regs_sweep_done_o = mt_sweep_done;

  lgn_ingress #(
      .TRACKERS(TRACKERS)
  ) u_ingress (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dist_ing_req_valid_i  (dist_slice_req_valid_i),
      .ing_dist_req_ready_o  (slice_dist_req_ready_o),
      .dist_ing_req_i        (dist_slice_req_i),
      .ing_dist_grant_o      (slice_dist_grant_o),
      .dist_ing_claim_i      (dist_slice_claim_i),
      .mt_ing_sweep_done_i   (mt_sweep_done),
      .trk_ing_free_i        (trk_ing_free),
      .trk_ing_busy_read_i   (trk_ing_busy_read),
      .trk_ing_busy_write_i  (trk_ing_busy_write),
      .trk_ing_busy_maint_i  (trk_ing_busy_maint),
      .ing_trk_alloc_valid_o (ing_trk_alloc_valid),
      .ing_trk_alloc_trk_o   (ing_trk_alloc_trk),
      .ing_trk_alloc_attr_o  (ing_trk_alloc_attr),
      .mt_ing_alloc_req_i    (mt_ing_alloc_req),
      .mt_ing_alloc_attr_i   (mt_ing_alloc_attr),
      .ing_mt_alloc_gnt_o    (ing_mt_alloc_gnt),
      .ing_mt_alloc_trk_o    (ing_mt_alloc_trk),
      .ing_lbuf_alloc_valid_o(ing_lbuf_alloc_valid),
      .ing_lbuf_alloc_trk_o  (ing_lbuf_alloc_trk),
      .ing_lbuf_wr_valid_o   (ing_lbuf_wr_valid),
      .ing_lbuf_wr_o         (ing_lbuf_wr),
      .ing_tp_head_valid_o   (ing_tp_head_valid),
      .ing_tp_head_trk_o     (ing_tp_head_trk),
      .tp_ing_head_pop_i     (tp_ing_head_pop),
      .ing_rej_valid_o       (slice_dist_rej_valid_o),
      .ing_rej_o             (slice_dist_rej_o),
      .dist_ing_rej_pop_i    (dist_slice_rej_pop_i),
      .ing_dist_rej_room_o   (slice_dist_rej_room_o),
      .ing_err_o             (slice_regs_err_o[ERR_SRC_ING])
  );

  lgn_tag_pipe #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_tag_pipe (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ing_tp_head_valid_i   (ing_tp_head_valid),
      .ing_tp_head_trk_i     (ing_tp_head_trk),
      .tp_ing_head_pop_o     (tp_ing_head_pop),
      .trk_tp_wake_valid_i   (trk_tp_wake_valid),
      .trk_tp_wake_trk_i     (trk_tp_wake_trk),
      .trk_tp_wake_op_i      (trk_tp_wake_op),
      .trk_tp_wake_attr_i    (trk_tp_wake_attr),
      .trk_tp_withhold_i     (trk_tp_withhold),
      .tp_trk_wake_pop_o     (tp_trk_wake_pop),
      .tp_trk_attr_trk_o     (tp_trk_attr_trk),
      .trk_tp_attr_i         (trk_tp_attr),
      .tp_trk_repair_trk_o   (tp_trk_repair_trk),
      .trk_tp_repair_attr_i  (trk_tp_repair_attr),
      .mt_tp_req_valid_i     (mt_tp_req_valid),
      .tp_mt_req_ready_o     (tp_mt_req_ready),
      .mt_tp_req_i           (mt_tp_req),
      .tp_mt_over_quota_o    (tp_mt_over_quota),
      .tp_trk_cam_valid_o    (tp_trk_cam_valid),
      .tp_trk_cam_line_o     (tp_trk_cam_line),
      .tp_trk_cam_trk_o      (tp_trk_cam_trk),
      .trk_tp_cam_i          (trk_tp_cam),
      .tp_trk_busy_line_o    (tp_trk_busy_line),
      .trk_tp_busy_ways_i    (trk_tp_busy_ways),
      .trk_tp_busy_trk_i     (trk_tp_busy_trk),
      .tp_out_valid_o        (tp_out_valid),
      .tp_out_o              (tp_out),
      .tp_trk_look_line_t4_o (tp_trk_look_line),
      .tp_trk_vic_link_t4_o  (tp_trk_vic_link),
      .tp_da_req_valid_o     (tp_da_req_valid),
      .tp_da_req_o           (tp_da_req),
      .tp_da_claim_banks_o   (tp_da_claim_banks),
      .tp_da_claim_write_o   (tp_da_claim_write),
      .da_tp_full_i          (da_tp_full),
      .rsp_tp_can_rsv_i      (rsp_tp_can_rsv),
      .tp_rsp_rsv_valid_o    (tp_rsp_rsv_valid),
      .tp_rsp_rsv_port_o     (tp_rsp_rsv_port),
      .tp_rsp_rel_valid_o    (tp_rsp_rel_valid),
      .tp_rsp_rel_port_o     (tp_rsp_rel_port),
      .tp_rsp_rel_count_o    (tp_rsp_rel_count),
      .regs_tp_cfg_i         (regs_slice_cfg_i),
      .regs_tp_end_interval_i(regs_slice_end_interval_i),
      .regs_tp_cnt_valid_i   (regs_slice_cnt_valid_i),
      .regs_tp_cnt_req_i     (regs_slice_cnt_req_i),
      .tp_regs_cnt_valid_o   (slice_regs_cnt_valid_o),
      .tp_regs_cnt_value_o   (slice_regs_cnt_value_o),
      .tp_err_o              (slice_regs_err_o[ERR_SRC_TP])
  );

  lgn_tracker #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_tracker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .trk_ing_free_o            (trk_ing_free),
      .trk_ing_busy_read_o       (trk_ing_busy_read),
      .trk_ing_busy_write_o      (trk_ing_busy_write),
      .trk_ing_busy_maint_o      (trk_ing_busy_maint),
      .ing_trk_alloc_valid_i     (ing_trk_alloc_valid),
      .ing_trk_alloc_trk_i       (ing_trk_alloc_trk),
      .ing_trk_alloc_attr_i      (ing_trk_alloc_attr),
      .trk_tp_wake_valid_o       (trk_tp_wake_valid),
      .trk_tp_wake_trk_o         (trk_tp_wake_trk),
      .trk_tp_wake_op_o          (trk_tp_wake_op),
      .trk_tp_wake_attr_o        (trk_tp_wake_attr),
      .tp_trk_wake_pop_i         (tp_trk_wake_pop),
      .tp_trk_attr_trk_i         (tp_trk_attr_trk),
      .trk_tp_attr_o             (trk_tp_attr),
      .tp_trk_repair_trk_i       (tp_trk_repair_trk),
      .trk_tp_repair_attr_o      (trk_tp_repair_attr),
      .tp_trk_cam_valid_i        (tp_trk_cam_valid),
      .tp_trk_cam_line_i         (tp_trk_cam_line),
      .tp_trk_cam_trk_i          (tp_trk_cam_trk),
      .trk_tp_cam_o              (trk_tp_cam),
      .tp_trk_busy_line_i        (tp_trk_busy_line),
      .trk_tp_busy_ways_o        (trk_tp_busy_ways),
      .trk_tp_busy_trk_o         (trk_tp_busy_trk),
      .tp_out_valid_i            (tp_out_valid),
      .tp_out_i                  (tp_out),
      .tp_trk_look_line_t4_i     (tp_trk_look_line),
      .tp_trk_vic_link_t4_i      (tp_trk_vic_link),
      .trk_axi_rd_valid_o        (trk_axi_rd_valid),
      .axi_trk_rd_ready_i        (axi_trk_rd_ready),
      .trk_axi_rd_o              (trk_axi_rd),
      .trk_axi_wr_valid_o        (trk_axi_wr_valid),
      .axi_trk_wr_ready_i        (axi_trk_wr_ready),
      .trk_axi_wr_o              (trk_axi_wr),
      .axi_trk_bdone_valid_i     (axi_trk_bdone_valid),
      .axi_trk_bdone_i           (axi_trk_bdone),
      .lbuf_trk_fill_done_valid_i(lbuf_trk_fill_done_valid),
      .lbuf_trk_fill_done_i      (lbuf_trk_fill_done),
      .lbuf_trk_vic_done_valid_i (lbuf_trk_vic_done_valid),
      .lbuf_trk_vic_done_trk_i   (lbuf_trk_vic_done_trk),
      .trk_da_req_valid_o        (trk_da_req_valid),
      .da_trk_req_ready_i        (da_trk_req_ready),
      .trk_da_req_o              (trk_da_req),
      .trk_tp_withhold_o         (trk_tp_withhold),
      .da_trk_done_valid_i       (da_trk_done_valid),
      .da_trk_done_i             (da_trk_done),
      .trk_lbuf_rsp_valid_o      (trk_lbuf_rsp_valid),
      .lbuf_trk_rsp_ready_i      (lbuf_trk_rsp_ready),
      .trk_lbuf_rsp_o            (trk_lbuf_rsp),
      .lbuf_trk_rsp_done_valid_i (lbuf_trk_rsp_done_valid),
      .lbuf_trk_rsp_done_trk_i   (lbuf_trk_rsp_done_trk),
      .trk_rsp_valid_o           (trk_rsp_valid),
      .rsp_trk_ready_i           (rsp_trk_ready),
      .trk_rsp_o                 (trk_rsp),
      .trk_mt_out_valid_o        (trk_mt_out_valid),
      .trk_mt_out_o              (trk_mt_out),
      .trk_mt_wr_pending_o       (trk_mt_wr_pending),
      .trk_mt_alloc_busy_o       (trk_mt_alloc_busy),
      .trk_err_o                 (slice_regs_err_o[ERR_SRC_TRK])
  );

  lgn_data_array #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_data_array (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tp_da_req_valid_i  (tp_da_req_valid),
      .tp_da_req_i        (tp_da_req),
      .tp_da_claim_banks_i(tp_da_claim_banks),
      .tp_da_claim_write_i(tp_da_claim_write),
      .da_tp_full_o       (da_tp_full),
      .trk_da_req_valid_i (trk_da_req_valid),
      .da_trk_req_ready_o (da_trk_req_ready),
      .trk_da_req_i       (trk_da_req),
      .mt_da_req_valid_i  (mt_da_req_valid),
      .da_mt_req_ready_o  (da_mt_req_ready),
      .mt_da_req_i        (mt_da_req),
      .da_mt_done_valid_o (da_mt_done_valid),
      .da_lbuf_rd_valid_o (da_lbuf_rd_valid),
      .lbuf_da_rd_ready_i (lbuf_da_rd_ready),
      .da_lbuf_rd_o       (da_lbuf_rd),
      .lbuf_da_rd_valid_i (lbuf_da_rd_valid),
      .lbuf_da_rd_i       (lbuf_da_rd),
      .da_lbuf_vic_valid_o(da_lbuf_vic_valid),
      .da_lbuf_vic_o      (da_lbuf_vic),
      .da_rsp_valid_o     (da_rsp_valid),
      .da_rsp_o           (da_rsp),
      .da_trk_done_valid_o(da_trk_done_valid),
      .da_trk_done_o      (da_trk_done),
      .da_err_o           (slice_regs_err_o[ERR_SRC_DA]),
      .da_ce_err_o        (slice_regs_err_o[ERR_SRC_DA_CE])
  );

  lgn_line_buffer #(
      .TRACKERS(TRACKERS)
  ) u_line_buffer (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .ing_lbuf_alloc_valid_i    (ing_lbuf_alloc_valid),
      .ing_lbuf_alloc_trk_i      (ing_lbuf_alloc_trk),
      .ing_lbuf_wr_valid_i       (ing_lbuf_wr_valid),
      .ing_lbuf_wr_i             (ing_lbuf_wr),
      .axi_lbuf_fill_valid_i     (axi_lbuf_fill_valid),
      .lbuf_axi_fill_ready_o     (lbuf_axi_fill_ready),
      .axi_lbuf_fill_i           (axi_lbuf_fill),
      .lbuf_trk_fill_done_valid_o(lbuf_trk_fill_done_valid),
      .lbuf_trk_fill_done_o      (lbuf_trk_fill_done),
      .da_lbuf_vic_valid_i       (da_lbuf_vic_valid),
      .da_lbuf_vic_i             (da_lbuf_vic),
      .lbuf_trk_vic_done_valid_o (lbuf_trk_vic_done_valid),
      .lbuf_trk_vic_done_trk_o   (lbuf_trk_vic_done_trk),
      .da_lbuf_rd_valid_i        (da_lbuf_rd_valid),
      .lbuf_da_rd_ready_o        (lbuf_da_rd_ready),
      .da_lbuf_rd_i              (da_lbuf_rd),
      .lbuf_da_rd_valid_o        (lbuf_da_rd_valid),
      .lbuf_da_rd_o              (lbuf_da_rd),
      .axi_lbuf_rd_valid_i       (axi_lbuf_rd_valid),
      .lbuf_axi_rd_ready_o       (lbuf_axi_rd_ready),
      .axi_lbuf_rd_i             (axi_lbuf_rd),
      .lbuf_axi_rd_valid_o       (lbuf_axi_rd_valid),
      .axi_lbuf_rd_ready_i       (axi_lbuf_rd_ready),
      .lbuf_axi_rd_o             (lbuf_axi_rd),
      .trk_lbuf_rsp_valid_i      (trk_lbuf_rsp_valid),
      .lbuf_trk_rsp_ready_o      (lbuf_trk_rsp_ready),
      .trk_lbuf_rsp_i            (trk_lbuf_rsp),
      .lbuf_rsp_valid_o          (lbuf_rsp_valid),
      .rsp_lbuf_ready_i          (rsp_lbuf_ready),
      .lbuf_rsp_o                (lbuf_rsp),
      .lbuf_trk_rsp_done_valid_o (lbuf_trk_rsp_done_valid),
      .lbuf_trk_rsp_done_trk_o   (lbuf_trk_rsp_done_trk),
      .lbuf_err_o                (slice_regs_err_o[ERR_SRC_LBUF]),
      .lbuf_ce_err_o             (slice_regs_err_o[ERR_SRC_LBUF_CE])
  );

  lgn_axi_master #(
      .TRACKERS(TRACKERS)
  ) u_axi_master (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .trk_axi_rd_valid_i   (trk_axi_rd_valid),
      .axi_trk_rd_ready_o   (axi_trk_rd_ready),
      .trk_axi_rd_i         (trk_axi_rd),
      .trk_axi_wr_valid_i   (trk_axi_wr_valid),
      .axi_trk_wr_ready_o   (axi_trk_wr_ready),
      .trk_axi_wr_i         (trk_axi_wr),
      .axi_lbuf_rd_valid_o  (axi_lbuf_rd_valid),
      .lbuf_axi_rd_ready_i  (lbuf_axi_rd_ready),
      .axi_lbuf_rd_o        (axi_lbuf_rd),
      .lbuf_axi_rd_valid_i  (lbuf_axi_rd_valid),
      .axi_lbuf_rd_ready_o  (axi_lbuf_rd_ready),
      .lbuf_axi_rd_i        (lbuf_axi_rd),
      .axi_lbuf_fill_valid_o(axi_lbuf_fill_valid),
      .lbuf_axi_fill_ready_i(lbuf_axi_fill_ready),
      .axi_lbuf_fill_o      (axi_lbuf_fill),
      .axi_trk_bdone_valid_o(axi_trk_bdone_valid),
      .axi_trk_bdone_o      (axi_trk_bdone),
      .axi_mem_ar_valid_o   (slice_mem_ar_valid_o),
      .mem_axi_ar_ready_i   (mem_slice_ar_ready_i),
      .axi_mem_ar_o         (slice_mem_ar_o),
      .axi_mem_aw_valid_o   (slice_mem_aw_valid_o),
      .mem_axi_aw_ready_i   (mem_slice_aw_ready_i),
      .axi_mem_aw_o         (slice_mem_aw_o),
      .axi_mem_w_valid_o    (slice_mem_w_valid_o),
      .mem_axi_w_ready_i    (mem_slice_w_ready_i),
      .axi_mem_w_o          (slice_mem_w_o),
      .mem_axi_r_valid_i    (mem_slice_r_valid_i),
      .axi_mem_r_ready_o    (slice_mem_r_ready_o),
      .mem_axi_r_i          (mem_slice_r_i),
      .mem_axi_b_valid_i    (mem_slice_b_valid_i),
      .axi_mem_b_ready_o    (slice_mem_b_ready_o),
      .mem_axi_b_i          (mem_slice_b_i),
      .axi_err_o            (slice_regs_err_o[ERR_SRC_AXI])
  );

  lgn_slice_resp u_slice_resp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .da_rsp_valid_i    (da_rsp_valid),
      .da_rsp_i          (da_rsp),
      .lbuf_rsp_valid_i  (lbuf_rsp_valid),
      .rsp_lbuf_ready_o  (rsp_lbuf_ready),
      .lbuf_rsp_i        (lbuf_rsp),
      .trk_rsp_valid_i   (trk_rsp_valid),
      .rsp_trk_ready_o   (rsp_trk_ready),
      .trk_rsp_i         (trk_rsp),
      .tp_rsp_rsv_valid_i(tp_rsp_rsv_valid),
      .tp_rsp_rsv_port_i (tp_rsp_rsv_port),
      .tp_rsp_rel_valid_i(tp_rsp_rel_valid),
      .tp_rsp_rel_port_i (tp_rsp_rel_port),
      .tp_rsp_rel_count_i(tp_rsp_rel_count),
      .rsp_tp_can_rsv_o  (rsp_tp_can_rsv),
      .rsp_dist_valid_o  (slice_dist_rsp_valid_o),
      .rsp_dist_o        (slice_dist_rsp_o),
      .dist_rsp_pop_i    (dist_slice_rsp_pop_i)
  );

  lgn_maint #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_maint (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .mt_sweep_done_o       (mt_sweep_done),
      .mt_tp_req_valid_o     (mt_tp_req_valid),
      .tp_mt_req_ready_i     (tp_mt_req_ready),
      .mt_tp_req_o           (mt_tp_req),
      .tp_out_valid_i        (trk_mt_out_valid),
      .tp_out_i              (trk_mt_out),
      .tp_mt_over_quota_i    (tp_mt_over_quota),
      .mt_ing_alloc_req_o    (mt_ing_alloc_req),
      .mt_ing_alloc_attr_o   (mt_ing_alloc_attr),
      .ing_mt_alloc_gnt_i    (ing_mt_alloc_gnt),
      .ing_mt_alloc_trk_i    (ing_mt_alloc_trk),
      .trk_mt_wr_pending_i   (trk_mt_wr_pending),
      .trk_mt_alloc_busy_i   (trk_mt_alloc_busy),
      .mt_da_req_valid_o     (mt_da_req_valid),
      .da_mt_req_ready_i     (da_mt_req_ready),
      .mt_da_req_o           (mt_da_req),
      .da_mt_done_valid_i    (da_mt_done_valid),
      .regs_mt_valid_i       (regs_slice_mt_valid_i),
      .regs_mt_cmd_i         (regs_slice_mt_cmd_i),
      .regs_mt_scrub_period_i(regs_slice_scrub_period_i),
      .mt_regs_done_o        (slice_regs_mt_done_o),
      .mt_err_o              (slice_regs_err_o[ERR_SRC_MT])
  );

endmodule
