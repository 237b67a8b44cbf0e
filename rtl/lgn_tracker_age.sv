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

  // Only the upper triangle is stored: upper[a][b] for a < b says a is older than b.
  logic [NUM_TRK-1:0][NUM_TRK-1:0] upper;
  logic [NUM_TRK-1:0][NUM_TRK-1:0] older;
  logic [NUM_TRK-1:0][NUM_TRK-1:0] older_than;  // row: trackers older than this one
  logic [NUM_TRK-1:0]              pick;

  for (genvar a = 0; a < NUM_TRK; a++) begin : g_row
    for (genvar b = 0; b < NUM_TRK; b++) begin : g_col
      if (a < b) begin : g_store
        logic older_bit_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            older_bit_q <= 1'b0;
          end else if (touch_valid_i && ((touch_trk_i == TRK_W'(a)) ||
                                         (touch_trk_i == TRK_W'(b)))) begin
            older_bit_q <= touch_trk_i == TRK_W'(b);
          end
        end

        assign upper[a][b] = older_bit_q;
      end else begin : g_none
        assign upper[a][b] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_TRK; a++) begin
      for (int b = 0; b < NUM_TRK; b++) begin
        if (a < b) begin
          older[a][b] = upper[a][b];
        end else if (a > b) begin
          older[a][b] = !upper[b][a];
        end else begin
          older[a][b] = 1'b0;
        end
      end
    end
  end

  // OLDEST PICK
  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      for (int other = 0; other < NUM_TRK; other++) begin
        older_than[trk][other] = older[other][trk];
      end
      pick[trk] = req_i[trk] && ((req_i & older_than[trk]) == '0);
    end
  end

  always_comb begin
    pick_trk_o = '0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      pick_trk_o |= pick[trk] ? TRK_W'(trk) : '0;
    end
  end

  assign pick_valid_o = req_i != '0;
  assign pick_o = pick;

endmodule
