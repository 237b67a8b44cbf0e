// Tracker CAM whose line-entry and victim valid inputs come from registers on its reset.
module lgn_tracker_cam_env
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_TRK-1:0]                  lentry_i,
    input logic [NUM_TRK-1:0]                  tail_i,
    input logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] line_i,
    input logic [NUM_TRK-1:0]                  vic_valid_i,
    input logic [NUM_TRK-1:0]                  vic_cap_i,
    input logic [NUM_TRK-1:0]                  vic_end_i,
    input logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] vic_line_i,
    input logic [NUM_TRK-1:0]                  alloc_busy_i,
    input logic [NUM_TRK-1:0][      WAY_W-1:0] way_i,

    input  logic                           lookup_valid_i,
    input  logic         [LINE_ADDR_W-1:0] lookup_line_i,
    input  logic         [      TRK_W-1:0] lookup_trk_i,
    output lgn_cam_rsp_t                   lookup_rsp_o,

    input  logic [LINE_ADDR_W-1:0]            busy_line_i,
    output logic [   NUM_WAYS-1:0]            busy_ways_o,
    output logic [   NUM_WAYS-1:0][TRK_W-1:0] busy_trk_o,

    input  logic [LINE_ADDR_W-1:0] out_line_i,
    input  logic [LINE_ADDR_W-1:0] out_victim_line_i,
    input  logic [      TRK_W-1:0] out_trk_i,
    input  logic [      TRK_W-1:0] out_link_i,
    input  logic                   pend_victim_i,
    input  logic [LINE_ADDR_W-1:0] pend_victim_line_i,
    input  logic [      TRK_W-1:0] pend_trk_i,
    output logic                   link_vic_ok_o,
    output logic                   order_hit_o,
    output logic [      TRK_W-1:0] order_trk_o,
    output logic                   vic_order_hit_o,
    output logic [      TRK_W-1:0] vic_order_trk_o,
    input  logic [    NUM_TRK-1:0] vic_wait_i
);

  // ENTRY REGISTERS
  // The tracker entries drive these two from their state flops, which the slice reset
  // clears together with the CAM.
  logic [NUM_TRK-1:0] env_lentry_q;
  logic [NUM_TRK-1:0] env_vic_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_lentry_q    <= '0;
      env_vic_valid_q <= '0;
    end else begin
      env_lentry_q    <= lentry_i;
      env_vic_valid_q <= vic_valid_i;
    end
  end

  lgn_tracker_cam #(
      .SETS(SETS)
  ) u_cam (
      .clk_i,
      .rst_ni,
      .lentry_i(env_lentry_q),
      .tail_i,
      .line_i,
      .vic_valid_i(env_vic_valid_q),
      .vic_cap_i,
      .vic_end_i,
      .vic_line_i,
      .alloc_busy_i,
      .way_i,
      .lookup_valid_i,
      .lookup_line_i,
      .lookup_trk_i,
      .lookup_rsp_o,
      .busy_line_i,
      .busy_ways_o,
      .busy_trk_o,
      .out_line_i,
      .out_victim_line_i,
      .out_trk_i,
      .out_link_i,
      .pend_victim_i,
      .pend_victim_line_i,
      .pend_trk_i,
      .link_vic_ok_o,
      .order_hit_o,
      .order_trk_o,
      .vic_order_hit_o,
      .vic_order_trk_o,
      .vic_wait_i
  );
endmodule
