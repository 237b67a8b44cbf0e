// Issue register of one tracker output channel.
module lgn_tracker_slot
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             cand_valid_i,
    input logic [TRK_W-1:0] cand_trk_i,
    input logic             allow_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [TRK_W-1:0] out_trk_o,

    output logic load_o,
    output logic fire_o
);

  logic             valid_q;
  logic [TRK_W-1:0] trk_q;

  assign fire_o = valid_q && out_ready_i;
  assign load_o = cand_valid_i && allow_i && (!valid_q || out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load_o || fire_o) begin
      valid_q <= load_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q <= '0;
    end else if (load_o) begin
      trk_q <= cand_trk_i;
    end
  end

  assign out_valid_o = valid_q;
  assign out_trk_o   = trk_q;

endmodule
