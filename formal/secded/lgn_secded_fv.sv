// Encoder and decoder back to back with up to two bits of the code word flipped.
module lgn_secded_fv #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8
) (
    input logic [DATA_W-1:0] data_i,
    input logic              poison_i,
    input logic [       6:0] first_i,   // flipped bit positions
    input logic [       6:0] second_i,
    input logic [       1:0] flips_i    // number of flips, 0 to 2
);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip;
  logic [DATA_W-1:0] data;
  logic              ce;
  logic              ue;
  logic              poison;

  lgn_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i  (data_i),
      .poison_i(poison_i),
      .code_o  (code)
  );

  always_comb begin
    flip = '0;
    if (flips_i >= 2'd1) flip[first_i] = 1'b1;
    if (flips_i == 2'd2) flip[second_i] = 1'b1;
  end

  lgn_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code_i  (code ^ flip),
      .data_o  (data),
      .ce_o    (ce),
      .ue_o    (ue),
      .poison_o(poison)
  );

  // LEGAL FLIPS
  // Positions name bits of the code word, and two flips hit two different bits.
  always_comb begin
    assume (flips_i != 2'd3);
    assume (32'(first_i) < CODE_W);
    assume (32'(second_i) < CODE_W);
    assume (flips_i != 2'd2 || first_i != second_i);
  end

  // PROPERTIES
  always_comb begin
    if (flips_i == 2'd0) begin
      assert (data == data_i && !ce && !ue && poison == poison_i);
    end
    if (flips_i == 2'd1 && !poison_i) begin
      assert (data == data_i && ce && !ue && !poison);
    end
    if (flips_i == 2'd2 && !poison_i) begin
      assert (ue && !ce && !poison);
    end
    // A poisoned word that takes one flip must never look correctable
    if (flips_i == 2'd1 && poison_i) begin
      assert (!ce && (ue || poison));
    end
  end

endmodule
