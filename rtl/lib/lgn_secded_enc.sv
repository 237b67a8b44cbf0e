// SECDED encoder with the poison check-bit pattern.
module lgn_secded_enc #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8
) (
    input  logic [        DATA_W-1:0] data_i,
    input  logic                      poison_i,
    output logic [DATA_W+CHECK_W-1:0] code_o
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

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      check ^= COLUMNS[i] & {CHECK_W{data_i[i]}};
    end
  end

  assign code_o = {check ^ (poison_i ? POISON : '0), data_i};

endmodule
