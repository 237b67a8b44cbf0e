// Black box of the ASAP7 fakeram7_256x256 single-port macro, for elaboration only.
(* blackbox *)
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
endmodule
