// Column tables of the Hsiao-style SECDED codes used on every array.
package lgn_ecc_pkg;

  localparam int unsigned SECDED_MAX_DATA_W = 64;
  localparam int unsigned SECDED_MAX_CHECK_W = 8;
  localparam logic [SECDED_MAX_CHECK_W-1:0] SECDED_POISON = 8'h7F;
  // Weight 7 like the poison pattern, so one more flip never decodes as correctable
  localparam logic [SECDED_MAX_CHECK_W-1:0] SECDED_STICKY = 8'hBF;

  typedef logic [SECDED_MAX_DATA_W-1:0][SECDED_MAX_CHECK_W-1:0] column_table_t;

  function automatic int unsigned popcount(input logic [SECDED_MAX_CHECK_W-1:0] value);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < SECDED_MAX_CHECK_W; i++) begin
      count += 32'(value[i]);
    end
    return count;
  endfunction

  // Data bit i takes the i-th weight-3 column, then the weight-5 columns, in ascending
  // order. Weight 7 is never used, so the poison syndrome matches no column.
  function automatic column_table_t build_table(input int unsigned check_w);
    column_table_t columns;
    int unsigned   index;
    columns = '0;
    index   = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 1; value < (1 << check_w); value++) begin
        if (popcount(SECDED_MAX_CHECK_W'(value)) == weight && index < SECDED_MAX_DATA_W) begin
          columns[index] = SECDED_MAX_CHECK_W'(value);
          index++;
        end
      end
    end
    return columns;
  endfunction

  // Built once here, because every encoder and decoder instance selects from them.
  localparam column_table_t COLUMNS_CHECK7 = build_table(7);
  localparam column_table_t COLUMNS_CHECK8 = build_table(8);

endpackage
