// Exhaustive single, double and poison flip checks for one SECDED size.
module secded_case #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8,
    parameter int unsigned SAMPLES = 6,
    parameter int unsigned SEED    = 1
) (
    output logic        done_o,
    output int unsigned errors_o
);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam logic [CHECK_W-1:0] POISON = CHECK_W'(8'h7F);

  logic [DATA_W-1:0] enc_data;
  logic              enc_poison;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic              dec_ce;
  logic              dec_ue;
  logic              dec_poison;

  lgn_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .code_o  (enc_code)
  );

  lgn_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code_i  (dec_code),
      .data_o  (dec_data),
      .ce_o    (dec_ce),
      .ue_o    (dec_ue),
      .poison_o(dec_poison)
  );

  int unsigned errors;
  int unsigned checks;
  logic [DATA_W-1:0][CHECK_W-1:0] columns;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i++) begin
      value[i] = 1'($urandom);
    end
    return value;
  endfunction

  task automatic encode(input logic [DATA_W-1:0] data, input logic poison,
                        output logic [CODE_W-1:0] code);
    enc_data   = data;
    enc_poison = poison;
    #1;
    code = enc_code;
  endtask

  task automatic expect_decode(input logic [CODE_W-1:0] code, input logic [DATA_W-1:0] data,
                               input logic ce, input logic ue, input logic poison,
                               input logic check_data, input string what);
    dec_code = code;
    #1;
    checks++;
    if (dec_ce !== ce || dec_ue !== ue || dec_poison !== poison ||
        (check_data && dec_data !== data)) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %0d/%0d %s: ce %b/%b ue %b/%b poison %b/%b data %h/%h", DATA_W, CHECK_W,
                 what, dec_ce, ce, dec_ue, ue, dec_poison, poison, dec_data, data);
      end
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] poisoned;
    logic [CODE_W-1:0] flipped;
    done_o = 1'b0;
    errors = 0;
    checks = 0;
    void'($urandom(SEED));

    // Column properties, read from the encoder one unit vector at a time
    for (int i = 0; i < DATA_W; i++) begin
      encode(DATA_W'(1) << i, 1'b0, code);
      columns[i] = code[DATA_W+:CHECK_W];
      if ($countones(
              columns[i]
          ) % 2 != 1 || $countones(
              columns[i]
          ) < 3 || columns[i] == POISON) begin
        errors++;
        $display("FAIL %0d/%0d column %0d = %b", DATA_W, CHECK_W, i, columns[i]);
      end
      for (int j = 0; j < i; j++) begin
        if (columns[j] == columns[i]) begin
          errors++;
          $display("FAIL %0d/%0d columns %0d and %0d equal", DATA_W, CHECK_W, j, i);
        end
      end
    end

    // Column order of the array layouts: weight-3 patterns ascending, then weight-5
    begin
      int column;
      column = 0;
      for (int weight = 3; weight <= 5; weight += 2) begin
        for (int value = 0; value < (1 << CHECK_W); value++) begin
          if ($countones(value) == weight && column < int'(DATA_W)) begin
            checks++;
            if (columns[column] != CHECK_W'(value)) begin
              errors++;
              $display("FAIL %0d/%0d column %0d = %b, expected %b", DATA_W, CHECK_W, column,
                       columns[column], CHECK_W'(value));
            end
            column++;
          end
        end
      end
    end

    for (int sample = 0; sample < int'(SAMPLES); sample ++) begin
      data = (sample == 0) ? '0 : (sample == 1) ? '1 : random_data();
      encode(data, 1'b0, code);

      // Linearity of the check bits
      begin
        logic [CHECK_W-1:0] expected_check;
        expected_check = '0;
        for (int i = 0; i < DATA_W; i++) begin
          if (data[i]) expected_check ^= columns[i];
        end
        checks++;
        if (code[DATA_W+:CHECK_W] !== expected_check || code[DATA_W-1:0] !== data) begin
          errors++;
          $display("FAIL %0d/%0d encode %h", DATA_W, CHECK_W, data);
        end
      end

      expect_decode(code, data, 1'b0, 1'b0, 1'b0, 1'b1, "clean");

      // Poison is the clean code with 0x7F on the check bits
      encode(data, 1'b1, poisoned);
      checks++;
      if (poisoned !== (code ^ {POISON, {DATA_W{1'b0}}})) begin
        errors++;
        $display("FAIL %0d/%0d poison encode %h", DATA_W, CHECK_W, data);
      end
      expect_decode(poisoned, data, 1'b0, 1'b0, 1'b1, 1'b1, "poison");

      for (int i = 0; i < int'(CODE_W); i++) begin
        flipped = code;
        flipped[i] ^= 1'b1;
        expect_decode(flipped, data, 1'b1, 1'b0, 1'b0, 1'b1, $sformatf("single %0d", i));

        flipped = poisoned;
        flipped[i] ^= 1'b1;
        expect_decode(flipped, data, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("poison+single %0d", i));

        // The sticky pattern of an uncorrectable data word, with and without one flip
        if (CHECK_W == 8) begin
          logic [CODE_W-1:0] sticky;
          sticky = code ^ {CHECK_W'(8'hBF), {DATA_W{1'b0}}};
          if (i == 0) expect_decode(sticky, data, 1'b0, 1'b1, 1'b0, 1'b0, "sticky");
          flipped = sticky;
          flipped[i] ^= 1'b1;
          expect_decode(flipped, data, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("sticky+single %0d", i));
        end

        for (int j = 0; j < i; j++) begin
          flipped = code;
          flipped[i] ^= 1'b1;
          flipped[j] ^= 1'b1;
          expect_decode(flipped, data, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("double %0d %0d", i, j));
        end
      end
    end

    $display("secded %0d/%0d: %0d checks, %0d errors", DATA_W, CHECK_W, checks, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
