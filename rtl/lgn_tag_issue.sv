// Issue arbitration of the tag pipeline: wake-ups, class queues and maintenance.
module lgn_tag_issue
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SOURCES
    input  logic                                     hold_i,
    input  logic                                     withhold_i,
    input  logic        [NUM_CLASSES-1:0]            ing_tp_head_valid_i,
    input  logic        [NUM_CLASSES-1:0][TRK_W-1:0] ing_tp_head_trk_i,
    output logic        [NUM_CLASSES-1:0]            tp_ing_head_pop_o,
    input  logic                                     trk_tp_wake_valid_i,
    input  logic        [      TRK_W-1:0]            trk_tp_wake_trk_i,
    input  lgn_tp_op_e                               trk_tp_wake_op_i,
    input  lgn_trk_attr_t                            trk_tp_wake_attr_i,
    output logic                                     tp_trk_wake_pop_o,
    input  logic                                     mt_tp_req_valid_i,
    output logic                                     tp_mt_req_ready_o,
    input  lgn_mt_req_t                              mt_tp_req_i,

    // QUOTA REPLAY MARKS
    input logic             replay_mark_valid_i,  // T5 replay of a replacement replay
    input logic [TRK_W-1:0] replay_mark_trk_i,
    input logic             front_busy_i,         // the issue register or T1 holds an op

    // ATTRIBUTE LOOKUP
    output logic          [TRK_W-1:0] tp_trk_attr_trk_o,
    input  lgn_trk_attr_t             trk_tp_attr_i,

    // BACKPRESSURE AND RESPONSE SPACE
    input  logic                 da_tp_full_i,
    input  logic [NUM_PORTS-1:0] rsp_tp_can_rsv_i,
    output logic                 tp_rsp_rsv_valid_o,
    output logic [   PORT_W-1:0] tp_rsp_rsv_port_o,

    // ISSUED OPERATION AT T0
    output logic                      issue_valid_o,
    output lgn_tp_op_e                issue_op_o,
    output logic          [TRK_W-1:0] issue_trk_o,
    output lgn_trk_attr_t             issue_attr_o,
    output logic          [WAY_W-1:0] issue_mt_way_o,
    output logic                      issue_mt_by_addr_o,
    output logic                      issue_mt_by_part_o,
    output logic                      issue_mt_drain_o,
    output logic                      issue_rsv_o          // two response entries reserved
);

  localparam int unsigned STARVE_W = 4;

  typedef enum logic [1:0] {
    SRC_NONE  = 2'd0,
    SRC_WAKE  = 2'd1,
    SRC_HEAD  = 2'd2,
    SRC_MAINT = 2'd3
  } source_e;

  // CLASS QUEUE ROUND ROBIN
  logic [NUM_CLASSES-1:0] head_gnt;
  logic                   head_idx;
  logic                   head_gnt_valid;
  logic                   head_advance;

  lgn_rr_arb #(
      .NUM(NUM_CLASSES)
  ) u_head_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ing_tp_head_valid_i),
      .advance_i  (head_advance),
      .gnt_o      (head_gnt),
      .gnt_idx_o  (head_idx),
      .gnt_valid_o(head_gnt_valid)
  );

  // MAINTENANCE SHARE
  // The maintenance engine wins one slot in 16 while it waits, so sweeps and flushes
  // progress under full request load.
  logic [STARVE_W-1:0] starve_q;
  logic                maint_forced;

  assign maint_forced = mt_tp_req_valid_i && (starve_q == '1);

  // SOURCE SELECTION
  source_e source;
  logic    slot_free;

  // A tracker fill refused for too long withholds the slot, so the data array claim is empty
  // four stages later and the fill can enter.
  assign slot_free = !hold_i && !da_tp_full_i && !withhold_i;

  always_comb begin
    source = SRC_NONE;
    if (slot_free) begin
      if (maint_forced) begin
        source = SRC_MAINT;
      end else if (trk_tp_wake_valid_i) begin
        source = SRC_WAKE;
      end else if (head_gnt_valid) begin
        source = SRC_HEAD;
      end else if (mt_tp_req_valid_i) begin
        source = SRC_MAINT;
      end
    end
  end

  // ATTRIBUTES
  // The shared port reads the granted class queue head. The wake port and a repair row
  // write bring the attributes of their trackers through ports of their own.
  lgn_trk_attr_t attr;

  assign tp_trk_attr_trk_o = ing_tp_head_trk_i[head_idx];
  assign attr = (source == SRC_WAKE) ? trk_tp_wake_attr_i : trk_tp_attr_i;

  // QUOTA SPACING
  // A marked lookup and a revisited drain step are sent only with the issue register and
  // T1 empty, so that they reach T3 with T4 and T5 empty and read exact quota flags.
  // Nothing else is sent while one waits, or the slots ahead of it would never drain.
  logic [NUM_TRK-1:0] mark_q;
  logic               wake_marked;
  logic               spacing_wait;

  assign wake_marked = trk_tp_wake_op_i == TP_OP_REQ
                    && (mark_q[trk_tp_wake_trk_i]
                        || (replay_mark_valid_i && replay_mark_trk_i == trk_tp_wake_trk_i));
  assign spacing_wait = front_busy_i && ((source == SRC_WAKE && wake_marked)
                                       || (source == SRC_MAINT && mt_tp_req_i.drain
                                           && mt_tp_req_i.revisit));

  // A read needs two entries of its port's response queue before it may issue.
  logic needs_rsv;
  logic blocked;

  assign needs_rsv = (source == SRC_WAKE || source == SRC_HEAD)
                   && attr.kind == KIND_READ
                   && (source == SRC_HEAD || trk_tp_wake_op_i == TP_OP_REQ);
  assign blocked = needs_rsv && !rsp_tp_can_rsv_i[attr.port] || spacing_wait;

  assign issue_valid_o = (source != SRC_NONE) && !blocked;
  assign issue_rsv_o = needs_rsv && !blocked;
  assign tp_rsp_rsv_valid_o = issue_rsv_o;
  assign tp_rsp_rsv_port_o = attr.port;
  assign issue_mt_way_o = mt_tp_req_i.way;
  assign issue_mt_by_addr_o = mt_tp_req_i.by_addr;
  assign issue_mt_by_part_o = mt_tp_req_i.by_part;
  assign issue_mt_drain_o = mt_tp_req_i.drain;

  always_comb begin
    issue_trk_o  = (source == SRC_WAKE) ? trk_tp_wake_trk_i : tp_trk_attr_trk_o;
    issue_attr_o = attr;
    issue_op_o   = TP_OP_REQ;
    unique case (source)
      SRC_WAKE: issue_op_o = trk_tp_wake_op_i;
      SRC_MAINT: begin
        issue_op_o        = mt_tp_req_i.op;
        issue_trk_o       = mt_tp_req_i.trk;
        issue_attr_o      = '0;
        issue_attr_o.kind = KIND_MAINT;
        issue_attr_o.line = mt_tp_req_i.line;
        issue_attr_o.part = mt_tp_req_i.part;
      end
      default:  ;
    endcase
  end

  // POPS
  assign tp_trk_wake_pop_o = issue_valid_o && source == SRC_WAKE;
  assign tp_mt_req_ready_o = issue_valid_o && source == SRC_MAINT;

  always_comb begin
    tp_ing_head_pop_o = '0;
    if (issue_valid_o && source == SRC_HEAD) begin
      tp_ing_head_pop_o = head_gnt;
    end
  end

  // A mark lasts until the tracker's next request issues from its class queue
  logic head_issue;

  assign head_issue = issue_valid_o && source == SRC_HEAD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (replay_mark_valid_i || head_issue) begin
      for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
        if (replay_mark_valid_i && replay_mark_trk_i == TRK_W'(trk)) begin
          mark_q[trk] <= 1'b1;
        end else if (head_issue && ing_tp_head_trk_i[head_idx] == TRK_W'(trk)) begin
          mark_q[trk] <= 1'b0;
        end
      end
    end
  end

  // A blocked head still moves the pointer so the other class gets the next slot.
  assign head_advance = source == SRC_HEAD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (tp_mt_req_ready_o || !mt_tp_req_valid_i) begin
      starve_q <= '0;
    end else if (starve_q != '1) begin
      starve_q <= starve_q + STARVE_W'(1);
    end
  end

endmodule
