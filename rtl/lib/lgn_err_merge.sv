// Error events of one cycle merged onto a registered uncorrectable and correctable port.
module lgn_err_merge
  import lgn_pkg::*;
#(
    parameter int unsigned   NUM     = 4,
    parameter lgn_err_code_e UE_CODE = ERR_DATA_UE,
    parameter lgn_err_code_e CE_CODE = ERR_DATA_CE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM-1:0]                 ue_i,
    input logic [NUM-1:0]                 ce_i,
    input logic [NUM-1:0][ERR_INFO_W-1:0] info_i,

    output lgn_err_evt_t ue_evt_o,
    output lgn_err_evt_t ce_evt_o
);

  lgn_err_evt_t ue_evt;
  lgn_err_evt_t ce_evt;

  if (NUM > (1 << ERR_EXTRA_W)) begin : g_num_check
    $error("lgn_err_merge: %0d sources do not fit the %0d-bit extra count", NUM, ERR_EXTRA_W);
  end

  // LOWEST SOURCE FIRST
  // Each port carries the lowest source's event, and the others of the cycle are counted
  // in extra.
  always_comb begin
    ue_evt = '0;
    ce_evt = '0;
    for (int source = NUM - 1; source >= 0; source--) begin
      if (ue_i[source]) begin
        ue_evt.extra = ue_evt.valid ? ue_evt.extra + 1'b1 : '0;
        ue_evt.valid = 1'b1;
        ue_evt.code  = UE_CODE;
        ue_evt.info  = info_i[source];
      end
      if (ce_i[source]) begin
        ce_evt.extra = ce_evt.valid ? ce_evt.extra + 1'b1 : '0;
        ce_evt.valid = 1'b1;
        ce_evt.code  = CE_CODE;
        ce_evt.info  = info_i[source];
      end
    end
  end

  // EVENT PORTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_evt_o <= '0;
      ce_evt_o <= '0;
    end else if (ue_evt.valid || ce_evt.valid || ue_evt_o.valid || ce_evt_o.valid) begin
      ue_evt_o <= ue_evt;
      ce_evt_o <= ce_evt;
    end
  end

endmodule
