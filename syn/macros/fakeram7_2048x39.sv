// Black box of the ASAP7 fakeram7_2048x39 single-port macro, for elaboration only.
(* blackbox *)
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
endmodule
