// Formal stand-in for the one-read-one-write RAM: every read returns any value.
module lgn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit HOLD_RDATA = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rdata_o = any_data;

endmodule
