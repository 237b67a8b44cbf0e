// Maintenance engine: set walker for the reset sweep and later maintenance walks.
module lgn_maint
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = DEFAULT_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // TAG PIPELINE
    output logic        mt_sweep_done_o,
    output logic        mt_tp_req_valid_o,
    input  logic        tp_mt_req_ready_i,
    output lgn_mt_req_t mt_tp_req_o,
    input  logic        tp_out_valid_i,
    input  lgn_tp_out_t tp_out_i,

    // TRACKERS AND INGRESS
    output logic                        mt_ing_alloc_req_o,
    output lgn_trk_attr_t               mt_ing_alloc_attr_o,
    input  logic                        ing_mt_alloc_gnt_i,
    input  logic          [  TRK_W-1:0] ing_mt_alloc_trk_i,
    input  logic          [NUM_TRK-1:0] trk_mt_wr_pending_i,
    input  logic          [NUM_TRK-1:0] trk_mt_alloc_busy_i,

    // DATA ARRAY
    output logic        mt_da_req_valid_o,
    input  logic        da_mt_req_ready_i,
    output lgn_da_req_t mt_da_req_o,
    input  logic        da_mt_done_valid_i,

    // REGISTERS
    input  logic                regs_mt_valid_i,
    input  lgn_mt_cmd_t         regs_mt_cmd_i,
    input  logic         [15:0] regs_mt_scrub_period_i,
    output logic                mt_regs_done_o,
    output lgn_err_evt_t        mt_err_o
);
  typedef enum logic [1:0] {
    WALK_SWEEP,
    WALK_IDLE
  } walk_state_e;

  localparam logic [SET_BITS-1:0] LAST_SET = SET_BITS'(SETS - 1);

  walk_state_e                state_q;
  walk_state_e                state_next;
  logic        [SET_BITS-1:0] set_q;
  logic                       set_last;
  logic                       issue;
  logic                       sweep_done_q;

  // SET WALKER
  assign set_last = set_q == LAST_SET;
  assign issue = mt_tp_req_valid_o && tp_mt_req_ready_i;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      WALK_SWEEP: if (issue && set_last) state_next = WALK_IDLE;
      default:    state_next = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_SWEEP;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
    end else if (issue) begin
      set_q <= set_last ? '0 : set_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (state_q == WALK_SWEEP && issue && set_last) begin
      sweep_done_q <= 1'b1;
    end
  end

  assign mt_sweep_done_o   = sweep_done_q;

  // MAINTENANCE SLOT
  assign mt_tp_req_valid_o = state_q == WALK_SWEEP;

  always_comb begin
    mt_tp_req_o = '0;
    mt_tp_req_o.op = TP_OP_SWEEP;
    mt_tp_req_o.line = LINE_ADDR_W'(set_q);
  end

  // IDLE PORTS
  // Clean, invalidate, drain and scrub walks are not built yet, so these ports stay idle.
  assign mt_ing_alloc_req_o = 1'b0;
  assign mt_ing_alloc_attr_o = '0;
  assign mt_da_req_valid_o = 1'b0;
  assign mt_da_req_o = '0;
  assign mt_regs_done_o = 1'b0;
  assign mt_err_o = '0;

  // Inputs of the walks that are not built yet
  logic unused;
  assign unused = ^{tp_out_valid_i, tp_out_i, ing_mt_alloc_gnt_i, ing_mt_alloc_trk_i,
                    trk_mt_wr_pending_i, trk_mt_alloc_busy_i, da_mt_req_ready_i,
                    da_mt_done_valid_i, regs_mt_valid_i, regs_mt_cmd_i, regs_mt_scrub_period_i};

endmodule
