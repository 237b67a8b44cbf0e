// One ASAP7 one-read-one-write macro chosen by its index in the macro table.
`ifdef SYNTHESIS

module lgn_ram_1r1w_cell #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned MACRO_DEPTH = lgn_macro_pkg::RF_DEPTH[MACRO],
    localparam int unsigned MACRO_WIDTH = lgn_macro_pkg::RF_WIDTH[MACRO],
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    re_i,
    input  logic [MACRO_ADDR_W-1:0] raddr_i,
    output logic [ MACRO_WIDTH-1:0] rdata_o,
    input  logic                    we_i,
    input  logic [MACRO_ADDR_W-1:0] waddr_i,
    input  logic [ MACRO_WIDTH-1:0] wdata_i
);
  // Each branch names one macro of the ASAP7 platform. The pin names are the ones in its LEF.
  if (MACRO == 0) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({MACRO_WIDTH{1'b1}})
    );
  end else if (MACRO == 1) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({MACRO_WIDTH{1'b1}})
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({MACRO_WIDTH{1'b1}})
    );
  end

endmodule

`endif
