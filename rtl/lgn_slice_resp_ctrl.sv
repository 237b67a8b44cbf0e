// Source selection and reservation decode in front of the slice response queues.
module lgn_slice_resp_ctrl
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SOURCES
    input  logic           da_rsp_valid_i,
    input  lgn_slice_rsp_t da_rsp_i,
    input  logic           lbuf_rsp_valid_i,
    output logic           rsp_lbuf_ready_o,
    input  lgn_slice_rsp_t lbuf_rsp_i,
    input  logic           trk_rsp_valid_i,
    output logic           rsp_trk_ready_o,
    input  lgn_slice_rsp_t trk_rsp_i,
    input  logic           ing_rsp_valid_i,
    output logic           rsp_ing_ready_o,
    input  lgn_slice_rsp_t ing_rsp_i,

    // TAG PIPELINE RESERVATIONS
    input logic              tp_rsp_rsv_valid_i,
    input logic [PORT_W-1:0] tp_rsp_rsv_port_i,
    input logic              tp_rsp_rel_valid_i,
    input logic [PORT_W-1:0] tp_rsp_rel_port_i,
    input logic [       1:0] tp_rsp_rel_count_i,

    // QUEUES
    output logic     [NUM_PORTS-1:0] queue_write_one_o,
    output logic     [NUM_PORTS-1:0] queue_write_two_o,
    output logic     [NUM_PORTS-1:0] queue_write_da_o,
    output lgn_rsp_t [NUM_PORTS-1:0] queue_write_first_o,
    output lgn_rsp_t                 queue_write_second_o,
    input  logic     [NUM_PORTS-1:0] queue_room_one_i,
    input  logic     [NUM_PORTS-1:0] queue_room_two_i,
    output logic     [NUM_PORTS-1:0] queue_rsv_o,
    output logic     [NUM_PORTS-1:0] queue_rel_o,
    output logic     [          1:0] queue_rel_count_o
);

  // DELAYED RELEASE
  logic rel_valid_q;
  logic [PORT_W-1:0] rel_port_q;
  logic [1:0] rel_count_q;

  // LINE BUFFER PAIR HOLD
  logic hold_valid_q;
  lgn_slice_rsp_t hold_q;

  // DATA ARRAY RESPONSE IN PROGRESS
  logic [NUM_PORTS-1:0] da_open_q;

  // WRITE SELECTION
  logic [NUM_PORTS-1:0] port_open;
  logic [NUM_PORTS-1:0] da_sel;
  logic [NUM_PORTS-1:0] lbuf_sel;
  logic [NUM_PORTS-1:0] trk_sel;
  logic [NUM_PORTS-1:0] ing_sel;
  logic lbuf_pair;
  logic lbuf_capture;
  logic lbuf_write_ok;
  logic [PORT_W-1:0] lbuf_port;

  // DELAYED RELEASE
  // A release is applied one cycle after the tag pipeline sends it, which keeps the replacement
  // write-back out of the reservation path. Entries stay reserved one cycle longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
    end else if (tp_rsp_rel_valid_i || rel_valid_q) begin
      rel_valid_q <= tp_rsp_rel_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tp_rsp_rel_valid_i) begin
      rel_port_q  <= tp_rsp_rel_port_i;
      rel_count_q <= tp_rsp_rel_count_i;
    end
  end

  // RESERVATION DECODE
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign queue_rsv_o[port] = tp_rsp_rsv_valid_i && tp_rsp_rsv_port_i == PORT_W'(port);
    assign queue_rel_o[port] = rel_valid_q && rel_port_q == PORT_W'(port);
    assign port_open[port] = !da_open_q[port] && !(da_rsp_valid_i && da_rsp_i.port == PORT_W'(port));
  end

  assign queue_rel_count_o = rel_count_q;

  // SOURCE SELECTION
  // The data array never waits. The line buffer goes next, then trackers, then ingress.
  // A two-beat line buffer response is held until both beats are in hand and then written
  // in one cycle, so it cannot interleave with data array beats of its port.
  assign lbuf_pair = hold_valid_q;
  assign lbuf_port = hold_valid_q ? hold_q.port : lbuf_rsp_i.port;
  assign lbuf_capture = lbuf_rsp_valid_i && !hold_valid_q && !lbuf_rsp_i.rsp.last;
  assign lbuf_write_ok = lbuf_rsp_valid_i && !lbuf_capture && port_open[lbuf_port] &&
      (lbuf_pair ? queue_room_two_i[lbuf_port] : queue_room_one_i[lbuf_port]);

  always_comb begin
    da_sel   = '0;
    lbuf_sel = '0;
    trk_sel  = '0;
    ing_sel  = '0;
    if (da_rsp_valid_i) begin
      da_sel[da_rsp_i.port] = 1'b1;
    end
    if (lbuf_write_ok) begin
      lbuf_sel[lbuf_port] = 1'b1;
    end
    if (trk_rsp_valid_i && port_open[trk_rsp_i.port] && queue_room_one_i[trk_rsp_i.port] &&
        !lbuf_sel[trk_rsp_i.port]) begin
      trk_sel[trk_rsp_i.port] = 1'b1;
    end
    if (ing_rsp_valid_i && port_open[ing_rsp_i.port] && queue_room_one_i[ing_rsp_i.port] &&
        !lbuf_sel[ing_rsp_i.port] && !trk_sel[ing_rsp_i.port]) begin
      ing_sel[ing_rsp_i.port] = 1'b1;
    end
  end

  assign rsp_lbuf_ready_o = lbuf_capture || lbuf_write_ok;
  assign rsp_trk_ready_o  = |trk_sel;
  assign rsp_ing_ready_o  = |ing_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (lbuf_capture || (lbuf_pair && lbuf_write_ok)) begin
      hold_valid_q <= lbuf_capture;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (lbuf_capture) begin
      hold_q <= lbuf_rsp_i;
    end
  end

  // QUEUE WRITES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_write
    assign queue_write_two_o[port] = lbuf_sel[port] && lbuf_pair;
    assign queue_write_one_o[port] = da_sel[port] || (lbuf_sel[port] && !lbuf_pair) ||
        trk_sel[port] || ing_sel[port];

    always_comb begin
      if (da_sel[port]) begin
        queue_write_first_o[port] = da_rsp_i.rsp;
      end else if (lbuf_sel[port]) begin
        queue_write_first_o[port] = lbuf_pair ? hold_q.rsp : lbuf_rsp_i.rsp;
      end else if (trk_sel[port]) begin
        queue_write_first_o[port] = trk_rsp_i.rsp;
      end else begin
        queue_write_first_o[port] = ing_rsp_i.rsp;
      end
    end

    // Data array response in progress
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        da_open_q[port] <= 1'b0;
      end else if (da_sel[port]) begin
        da_open_q[port] <= !da_rsp_i.rsp.last;
      end
    end
  end

  assign queue_write_da_o = da_sel;
  assign queue_write_second_o = lbuf_rsp_i.rsp;

endmodule
