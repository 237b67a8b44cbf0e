// Black box of the ASAP7 fakeram7_64x25 single-port macro, for elaboration only.
(* blackbox *)
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);
endmodule
