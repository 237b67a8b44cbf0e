interface lgn_port_if
  import lgn_pkg::*;
(
    input logic clk_i
);
  logic req_valid;
  logic req_ready;
  lgn_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  lgn_rsp_t rsp;
  logic [GRANT_W-1:0] grant;
endinterface
