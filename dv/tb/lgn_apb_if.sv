interface lgn_apb_if
  import lgn_pkg::*;
(
    input logic clk_i
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq_error;
  logic irq_maint;
endinterface
