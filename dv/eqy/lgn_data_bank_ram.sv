// Single-port RAM with open pins, for equivalence proofs of the data bank.
module lgn_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit HOLD_RDATA = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);
  // The proof script turns the read data into an input and the other pins into outputs.
endmodule
