// One ASAP7 single-port macro chosen by its index in the macro table.
`ifdef SYNTHESIS

module lgn_ram_sp_cell #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned MACRO_DEPTH = lgn_macro_pkg::SP_DEPTH[MACRO],
    localparam int unsigned MACRO_WIDTH = lgn_macro_pkg::SP_WIDTH[MACRO],
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    ce_i,
    input  logic                    we_i,
    input  logic [MACRO_ADDR_W-1:0] addr_i,
    input  logic [ MACRO_WIDTH-1:0] wdata_i,
    output logic [ MACRO_WIDTH-1:0] rdata_o
);
  // Each branch names one macro of the ASAP7 platform. The pin names are the ones in its LEF.
  if (MACRO == 0) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 1) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 2) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 3) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 4) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 5) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 6) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (MACRO == 7) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end

endmodule

`endif
