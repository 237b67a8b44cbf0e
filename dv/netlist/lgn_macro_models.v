// Behavioral models of the ASAP7 fakeram7 and fakeregfile macros for netlist simulation.
`timescale 1ns / 1ps

module lgn_sp_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter ADDR_W = 6;
  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];  // unknown until written

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module lgn_rf_model (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in);
  parameter DEPTH = 64;
  parameter WIDTH = 64;
  parameter ADDR_W = 6;
  input rclk;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule

module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [10:0] addr_in;
  input [38:0] wd_in;
  output [38:0] rd_out;

  lgn_sp_model #(2048, 39, 11) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_256x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  lgn_sp_model #(256, 256, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  lgn_sp_model #(64, 256, 6) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_256x32 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [31:0] wd_in;
  output [31:0] rd_out;

  lgn_sp_model #(256, 32, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_256x34 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [33:0] wd_in;
  output [33:0] rd_out;

  lgn_sp_model #(256, 34, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_128x64 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;

  lgn_sp_model #(128, 64, 7) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x21 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [20:0] wd_in;
  output [20:0] rd_out;

  lgn_sp_model #(64, 21, 6) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x25 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [24:0] wd_in;
  output [24:0] rd_out;

  lgn_sp_model #(64, 25, 6) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x28 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [27:0] wd_in;
  output [27:0] rd_out;

  lgn_sp_model #(64, 28, 6) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeregfile_128x64 (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk;
  input ren_in;
  input [6:0] raddr_in;
  output [63:0] rdata_out;
  input wclk;
  input wen_in;
  input [6:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;

  lgn_rf_model #(128, 64, 7) u_model (
      rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in
  );
endmodule

module fakeregfile_64x64 (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk;
  input ren_in;
  input [5:0] raddr_in;
  output [63:0] rdata_out;
  input wclk;
  input wen_in;
  input [5:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;

  lgn_rf_model #(64, 64, 6) u_model (
      rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in
  );
endmodule

module fakeregfile_32x46 (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk;
  input ren_in;
  input [4:0] raddr_in;
  output [45:0] rdata_out;
  input wclk;
  input wen_in;
  input [4:0] waddr_in;
  input [45:0] wdata_in;
  input [45:0] wmask_in;

  lgn_rf_model #(32, 46, 5) u_model (
      rclk, ren_in, raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in
  );
endmodule
