// Assertions that every decoded word is a code word or one flip from one.
module lgn_secded_dec_chk #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8
) (
    input logic [DATA_W+CHECK_W-1:0] code_i,
    input logic [        DATA_W-1:0] data_o,
    input logic                      ce_o,
    input logic                      ue_o,
    input logic                      poison_o
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CODE_W-1:0] clean;
  logic [CODE_W-1:0] poisoned;
  logic [CODE_W-1:0] distance;

  lgn_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_clean (
      .data_i  (data_o),
      .poison_i(1'b0),
      .code_o  (clean)
  );

  lgn_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_poisoned (
      .data_i  (data_o),
      .poison_i(1'b1),
      .code_o  (poisoned)
  );

  assign distance = code_i ^ clean;

  // The decoder is combinational, so these are immediate assertions on every change
  always_comb begin
    if (!$isunknown(code_i)) begin
      a_one_verdict : assert (32'(ce_o) + 32'(ue_o) + 32'(poison_o) <= 1);
      a_clean_word : assert (ce_o || ue_o || poison_o || distance == '0);
      a_poison_word : assert (!poison_o || code_i == poisoned);
      a_corrected_one_flip : assert (!ce_o || $onehot(distance));
    end
  end

endmodule

bind lgn_secded_dec lgn_secded_dec_chk #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_lgn_secded_dec_chk (
    .code_i  (code_i),
    .data_o  (data_o),
    .ce_o    (ce_o),
    .ue_o    (ue_o),
    .poison_o(poison_o)
);
