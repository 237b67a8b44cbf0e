// Error codes that reach the error records.
module lgn_regs_err_cov
  import lgn_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input lgn_err_evt_t [NUM_SLICES-1:0][NUM_ERR_SRC-1:0] slice_regs_err_i,
    input lgn_err_evt_t                                   regs_err_i
);

  covergroup cg_error_code with function sample (lgn_err_code_e code);
    option.per_instance = 0;
    cp_code: coverpoint code {
      bins req_opcode = {ERR_REQ_OPCODE};
      bins req_cross = {ERR_REQ_CROSS};
      bins req_part = {ERR_REQ_PART};
      bins req_credit = {ERR_REQ_CREDIT};
      bins req_rsv_timeout = {ERR_REQ_RSV_TIMEOUT};
      bins req_owed_sat = {ERR_REQ_OWED_SAT};
      bins reg_refused = {ERR_REG_REFUSED};
      bins tag_ce = {ERR_TAG_CE};
      bins data_ce = {ERR_DATA_CE};
      bins repl_parity = {ERR_REPL_PARITY};
      bins lbuf_ce = {ERR_LBUF_CE};
      bins tag_ue = {ERR_TAG_UE};
      bins data_ue = {ERR_DATA_UE};
      bins lbuf_ue = {ERR_LBUF_UE};
      bins axi_rresp = {ERR_AXI_RRESP};
      bins axi_bresp = {ERR_AXI_BRESP};
      bins axi_stray_r = {ERR_AXI_STRAY_R};
      bins axi_stray_b = {ERR_AXI_STRAY_B};
      bins drain_over_quota = {ERR_DRAIN_OVER_QUOTA};
    }
  endgroup

  cg_error_code cg_error_code_i = new();

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
          if (slice_regs_err_i[slice][source].valid) begin
            cg_error_code_i.sample(lgn_err_code_e'(slice_regs_err_i[slice][source].code));
          end
        end
      end
      if (regs_err_i.valid) begin
        cg_error_code_i.sample(lgn_err_code_e'(regs_err_i.code));
      end
    end
  end

endmodule

bind lgn_regs_err lgn_regs_err_cov u_lgn_regs_err_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slice_regs_err_i(slice_regs_err_i),
    .regs_err_i      (regs_err_i)
);
