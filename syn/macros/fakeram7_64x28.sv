// Black box of the ASAP7 fakeram7_64x28 single-port macro, for elaboration only.
(* blackbox *)
module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
endmodule
