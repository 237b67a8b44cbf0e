// SECDED decoder that corrects one flip and recognizes the poison pattern.
module lgn_secded_dec #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8
) (
    input  logic [DATA_W+CHECK_W-1:0] code_i,
    output logic [        DATA_W-1:0] data_o,
    output logic                      ce_o,
    output logic                      ue_o,
    output logic                      poison_o
);
  import lgn_ecc_pkg::*;

  // COLUMN TABLE
  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = build_columns();

  function automatic logic [DATA_W-1:0][CHECK_W-1:0] build_columns();
    logic [DATA_W-1:0][CHECK_W-1:0] table_columns;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      table_columns[i] = (CHECK_W == 7) ? CHECK_W'(COLUMNS_CHECK7[i]) : CHECK_W'(COLUMNS_CHECK8[i]);
    end
    return table_columns;
  endfunction

  localparam logic [CHECK_W-1:0] POISON = CHECK_W'(SECDED_POISON);

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic               check_flip;
  logic               syndrome_zero;
  logic               syndrome_poison;

  assign data  = code_i[DATA_W-1:0];
  assign check = code_i[DATA_W+:CHECK_W];

  // SYNDROME
  always_comb begin
    syndrome = check;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndrome ^= COLUMNS[i] & {CHECK_W{data[i]}};
    end
  end

  // COLUMN MATCH
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_flip[i] = syndrome == COLUMNS[i];
    end
    check_flip = 1'b0;
    for (int unsigned j = 0; j < CHECK_W; j++) begin
      check_flip |= syndrome == (CHECK_W'(1) << j);
    end
  end

  assign syndrome_zero   = syndrome == '0;
  assign syndrome_poison = syndrome == POISON;

  assign data_o          = data ^ data_flip;
  assign ce_o            = (|data_flip) | check_flip;
  assign poison_o        = syndrome_poison;
  assign ue_o            = !syndrome_zero && !syndrome_poison && !ce_o;

endmodule
