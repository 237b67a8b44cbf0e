// Assertions on the APB4 slave, the configuration limits, error records and interrupts.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole structures and reads only some of their fields.
module lgn_regs_chk
  import lgn_pkg::*;
#(
    localparam int unsigned NUM_RECORDS = 1 + 2 * NUM_SLICES,
    localparam int unsigned REC_COUNT_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                           apb_regs_psel_i,
    input logic                           apb_regs_penable_i,
    input logic                           apb_regs_pwrite_i,
    input logic          [APB_ADDR_W-1:0] apb_regs_paddr_i,
    input logic                           regs_apb_pready_o,
    input logic                           regs_apb_pslverr_o,
    input lgn_part_cfg_t                  regs_slice_cfg_o,
    input logic                           regs_slice_end_interval_o,
    input logic          [NUM_SLICES-1:0] regs_slice_mt_valid_o,
    input logic          [NUM_SLICES-1:0] regs_slice_cnt_valid_o,
    input logic                           regs_irq_error_o,
    input logic                           regs_irq_maint_o,

    // INTERNAL STATE
    input logic                                        alive_q,
    input logic                                        wr,
    input logic                                        refuse,
    input logic [      NUM_PARTS-1:0][   NUM_WAYS-1:0] way_mask_q,
    input logic [      NUM_PARTS-1:0][           31:0] quota_q,
    input logic [INTERVAL_LOG2_W-1:0]                  interval_log2_q,
    input logic [                3:0]                  irq_status_q,
    input logic [                3:0]                  irq_enable_q,
    input logic                                        maint_busy_q,
    input logic [    NUM_RECORDS-1:0]                  rec_valid,
    input logic [    NUM_RECORDS-1:0]                  rec_overflow,
    input logic [    NUM_RECORDS-1:0][REC_COUNT_W-1:0] rec_count
);

  // APB
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alive_q |-> !regs_apb_pready_o);

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_apb_pready_o |-> apb_regs_psel_i && apb_regs_penable_i);

  // A response lasts one cycle, so the next access phase is not taken as completed
  a_ready_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_apb_pready_o |=> !regs_apb_pready_o);

  a_slverr_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_apb_pslverr_o |-> regs_apb_pready_o);

  // CONFIGURATION LIMITS
  a_interval_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      interval_log2_q >= INTERVAL_LOG2_W'(INTERVAL_LOG2_MIN) &&
      interval_log2_q <= INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX));

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
    a_mask_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) way_mask_q[part] != '0);

    a_quota_not_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !quota_q[part][31]);

    a_cfg_mask_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) regs_slice_cfg_o.way_mask[part] != '0);
  end

  a_refused_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr && refuse |=> $stable(
      way_mask_q
  ) && $stable(
      quota_q
  ) && $stable(
      interval_log2_q
  ));

  // PULSES
  a_end_interval_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_slice_end_interval_o |=> !regs_slice_end_interval_o);

  a_mt_valid_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_slice_mt_valid_o != '0 |=> regs_slice_mt_valid_o == '0 && maint_busy_q);

  a_cnt_valid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(regs_slice_cnt_valid_o));

  // ERROR RECORDS
  for (genvar rec = 0; rec < NUM_RECORDS; rec++) begin : g_rec
    a_rec_valid_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_valid[rec] == (rec_count[rec] != '0));

    a_rec_overflow_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_overflow[rec] == (rec_count[rec] > REC_COUNT_W'(1)));
  end

  // INTERRUPTS
  a_irq_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> regs_irq_error_o == |$past(
      irq_status_q[2:0] & irq_enable_q[2:0]
  ));

  a_irq_maint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> regs_irq_maint_o == $past(
      irq_status_q[3] && irq_enable_q[3]
  ));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_regs lgn_regs_chk u_lgn_regs_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .apb_regs_psel_i          (apb_regs_psel_i),
    .apb_regs_penable_i       (apb_regs_penable_i),
    .apb_regs_pwrite_i        (apb_regs_pwrite_i),
    .apb_regs_paddr_i         (apb_regs_paddr_i),
    .regs_apb_pready_o        (regs_apb_pready_o),
    .regs_apb_pslverr_o       (regs_apb_pslverr_o),
    .regs_slice_cfg_o         (regs_slice_cfg_o),
    .regs_slice_end_interval_o(regs_slice_end_interval_o),
    .regs_slice_mt_valid_o    (regs_slice_mt_valid_o),
    .regs_slice_cnt_valid_o   (regs_slice_cnt_valid_o),
    .regs_irq_error_o         (regs_irq_error_o),
    .regs_irq_maint_o         (regs_irq_maint_o),
    .alive_q                  (alive_q),
    .wr                       (wr),
    .refuse                   (refuse),
    .way_mask_q               (way_mask_q),
    .quota_q                  (quota_q),
    .interval_log2_q          (interval_log2_q),
    .irq_status_q             (irq_status_q),
    .irq_enable_q             (irq_enable_q),
    .maint_busy_q             (maint_busy_q),
    .rec_valid                (rec_valid),
    .rec_overflow             (rec_overflow),
    .rec_count                (rec_count)
);
