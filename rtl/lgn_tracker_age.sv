// Age order of trackers by their latest outcome, with an oldest-first pick.
module lgn_tracker_age
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             touch_valid_i,  // tracker becomes the youngest
    input logic [TRK_W-1:0] touch_trk_i,

    input  logic [NUM_TRK-1:0] req_i,
    output logic               pick_valid_o,
    output logic [NUM_TRK-1:0] pick_o,
    output logic [  TRK_W-1:0] pick_trk_o
);

  // Only the upper triangle is stored, one row per tracker. Bit b of row a, for b above a,
  // says that a is older than b. Rows are kept as whole vectors, so a touch updates a row
  // with one mask and the pick works on rows instead of single bits.
  logic [NUM_TRK-1:0] touch_vec;
  logic [NUM_TRK-1:0] younger[NUM_TRK];  // trackers above a and younger than it
  logic [NUM_TRK-1:0] above[NUM_TRK];  // trackers above a
  logic [NUM_TRK-1:0] row_beaten;  // requesters with an older requester above them
  logic [NUM_TRK-1:0] col_beaten;  // requesters with an older requester below them
  logic [NUM_TRK-1:0] pick;

  assign touch_vec = touch_valid_i ? (NUM_TRK'(1) << touch_trk_i) : '0;

  // AGE ROWS
  // A touched tracker becomes younger than every other one. Its own row is cleared and
  // its bit is set in the rows below it.
  for (genvar a = 0; a < NUM_TRK - 1; a++) begin : g_row
    logic [NUM_TRK-1:a+1] younger_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        younger_q <= '0;
      end else if (touch_valid_i) begin
        younger_q <= touch_vec[a] ? '0 : (younger_q | touch_vec[NUM_TRK-1:a+1]);
      end
    end

    assign younger[a] = {younger_q, {(a + 1) {1'b0}}};
    assign above[a]   = {{(NUM_TRK - 1 - a) {1'b1}}, {(a + 1) {1'b0}}};
  end

  assign younger[NUM_TRK-1] = '0;
  assign above[NUM_TRK-1]   = '0;

  // OLDEST PICK
  always_comb begin
    col_beaten = '0;
    for (int a = 0; a < NUM_TRK; a++) begin
      row_beaten[a] = (req_i & above[a] & ~younger[a]) != '0;
      col_beaten |= req_i[a] ? younger[a] : '0;
    end
  end

  assign pick = req_i & ~row_beaten & ~col_beaten;

  always_comb begin
    pick_trk_o = '0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      pick_trk_o |= pick[trk] ? TRK_W'(trk) : '0;
    end
  end

  assign pick_valid_o = req_i != '0;
  assign pick_o = pick;

endmodule
