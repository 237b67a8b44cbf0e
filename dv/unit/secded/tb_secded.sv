// Testbench of the SECDED encoder and decoder at every size in use.
module tb_secded #(
    parameter int unsigned SETS = 16  // taken by the runner, unused here
);
  localparam int unsigned NUM_SIZES = 4;
  localparam longint unsigned STEP_LIMIT = 100_000;  // a passing run takes 16,726 steps

  logic        [NUM_SIZES-1:0] done;
  int unsigned                 errors[NUM_SIZES];

  secded_case #(
      .DATA_W (64),
      .CHECK_W(8),
      .SEED   (11)
  ) u_data (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  secded_case #(
      .DATA_W (41),
      .CHECK_W(7),
      .SEED   (12)
  ) u_tag_large (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  secded_case #(
      .DATA_W (43),
      .CHECK_W(7),
      .SEED   (13)
  ) u_tag_small (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  secded_case #(
      .DATA_W (32),
      .CHECK_W(7),
      .SEED   (14)
  ) u_strobe (
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // The runner names the test with +TEST
  function automatic string test_name();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_secded";
    return name;
  endfunction

  // STEP WATCHDOG
  initial begin
    longint unsigned step_limit;
    step_limit = STEP_LIMIT;
    void'($value$plusargs("CYCLES=%d", step_limit));
    repeat (step_limit) #1;
    $display("FAIL %s: step watchdog, no verdict after %0d steps", test_name(), step_limit);
    $finish;
  end

  initial begin
    int unsigned total;
    wait (done == '1);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("PASS %s", test_name());
    else $display("FAIL %s: %0d errors", test_name(), total);
    $finish;
  end

endmodule
