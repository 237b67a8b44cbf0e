// Age order of trackers by their latest outcome, with an oldest-first pick.
module lgn_tracker_age
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             touch_valid_i,  // tracker becomes the youngest
    input logic [TRK_W-1:0] touch_trk_i,

    input  logic [TRACKERS-1:0] req_i,
    output logic                pick_valid_o,
    output logic [TRACKERS-1:0] pick_o,
    output logic [   TRK_W-1:0] pick_trk_o
);

  // Only the upper triangle is stored, one row per tracker. Bit b of row a, for b above a,
  // says that a is older than b. Rows are kept as whole vectors, so a touch updates a row
  // with one mask and the pick works on rows instead of single bits.
  logic [TRACKERS-1:0] touch_vec;
  logic [TRACKERS-1:0] younger[TRACKERS];  // trackers above a and younger than it
  logic [TRACKERS-1:0] above[TRACKERS];  // trackers above a
  logic [TRACKERS-1:0] row_beaten;  // requesters with an older requester above them
  logic [TRACKERS-1:0] col_beaten;  // requesters with an older requester below them
  logic [TRACKERS-1:0] pick;

  assign touch_vec = touch_valid_i ? (TRACKERS'(1) << touch_trk_i) : '0;

  // AGE ROWS
  // A touched tracker becomes younger than every other one. Its own row is cleared and
  // its bit is set in the rows below it.
  for (genvar a = 0; a < TRACKERS - 1; a++) begin : g_row
    logic [TRACKERS-1:a+1] younger_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        younger_q <= '0;
      end else if (touch_valid_i) begin
        younger_q <= touch_vec[a] ? '0 : (younger_q | touch_vec[TRACKERS-1:a+1]);
      end
    end

    assign younger[a] = {younger_q, {(a + 1) {1'b0}}};
    assign above[a]   = {{(TRACKERS - 1 - a) {1'b1}}, {(a + 1) {1'b0}}};
  end

  assign younger[TRACKERS-1] = '0;
  assign above[TRACKERS-1]   = '0;

  // OLDEST PICK
  always_comb begin
    col_beaten = '0;
    for (int a = 0; a < TRACKERS; a++) begin
      row_beaten[a] = (req_i & above[a] & ~younger[a]) != '0;
      col_beaten |= req_i[a] ? younger[a] : '0;
    end
  end

  assign pick = req_i & ~row_beaten & ~col_beaten;

  always_comb begin
    pick_trk_o = '0;
    for (int trk = 0; trk < TRACKERS; trk++) begin
      pick_trk_o |= pick[trk] ? TRK_W'(trk) : '0;
    end
  end

  assign pick_valid_o = req_i != '0;
  assign pick_o = pick;

endmodule
