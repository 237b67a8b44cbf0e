// Source selection and reservation decode in front of the slice response queues.
module lgn_slice_resp_ctrl
  import lgn_pkg::*;
#(
    localparam int unsigned NUM_SOURCES = 2  // line buffer and trackers
) (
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

    // TAG PIPELINE RESERVATIONS
    input logic              tp_rsp_rsv_valid_i,
    input logic [PORT_W-1:0] tp_rsp_rsv_port_i,
    input logic              tp_rsp_rel_valid_i,
    input logic [PORT_W-1:0] tp_rsp_rel_port_i,
    input logic [       1:0] tp_rsp_rel_count_i,

    // QUEUES
    output logic     [NUM_PORTS-1:0]                  queue_write_one_o,
    output logic     [NUM_PORTS-1:0]                  queue_write_two_o,
    output logic     [NUM_PORTS-1:0]                  queue_write_da_o,
    output lgn_rsp_t [NUM_PORTS-1:0]                  queue_write_first_o,
    output lgn_rsp_t                                  queue_write_second_o,
    input  logic     [NUM_PORTS-1:0]                  queue_room_one_i,
    input  logic     [NUM_PORTS-1:0]                  queue_room_two_i,
    output logic     [NUM_PORTS-1:0]                  queue_rsv_o,
    output logic     [NUM_PORTS-1:0]                  queue_rel_o,
    output logic     [          1:0]                  queue_rel_count_o,
    output logic     [NUM_PORTS-1:0][NUM_SOURCES-1:0] queue_src_wait_o
);

  localparam int unsigned SRC_W = $clog2(NUM_SOURCES);
  localparam logic [SRC_W-1:0] SRC_LBUF = SRC_W'(0);
  localparam logic [SRC_W-1:0] SRC_TRK = SRC_W'(1);

  // DELAYED RELEASE
  logic rel_valid_q;
  logic [PORT_W-1:0] rel_port_q;
  logic [1:0] rel_count_q;

  // LINE BUFFER PAIR HOLD
  logic hold_valid_q;
  lgn_slice_rsp_t hold_q;

  // DATA ARRAY RESPONSE IN PROGRESS
  logic [NUM_PORTS-1:0] da_open_q;

  // SOURCE TURNS
  logic [NUM_PORTS-1:0][SRC_W-1:0] last_src_q;  // last source that wrote the port

  // WRITE SELECTION
  logic [NUM_PORTS-1:0] port_open;
  logic [NUM_PORTS-1:0] da_sel;
  logic [NUM_PORTS-1:0] lbuf_sel;
  logic [NUM_PORTS-1:0] trk_sel;
  logic [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_offer;
  logic [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_pick;
  logic [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_fit;
  logic [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_gnt;
  logic lbuf_pair;
  logic lbuf_capture;
  logic lbuf_offer;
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
  // The data array never waits. A two-beat line buffer response is held until both beats
  // are in hand and then written in one cycle, so it cannot interleave with data array
  // beats of its port.
  assign lbuf_pair = hold_valid_q;
  assign lbuf_port = hold_valid_q ? hold_q.port : lbuf_rsp_i.port;
  assign lbuf_capture = lbuf_rsp_valid_i && !hold_valid_q && !lbuf_rsp_i.rsp.last;
  assign lbuf_offer = lbuf_rsp_valid_i && !lbuf_capture;

  // SOURCE TURNS
  // The line buffer and the trackers take turns at each port when both offer a response
  // for it. The pick ignores room, so that one-entry writes cannot keep a two-beat
  // response out of the port for good.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_turn
    assign src_offer[port][SRC_LBUF] = lbuf_offer && lbuf_port == PORT_W'(port);
    assign src_offer[port][SRC_TRK]  = trk_rsp_valid_i && trk_rsp_i.port == PORT_W'(port);

    always_comb begin
      logic [SRC_W-1:0] src;
      src_pick[port] = '0;
      src = last_src_q[port];
      for (int unsigned step = 0; step < NUM_SOURCES; step++) begin
        src = (src == SRC_W'(NUM_SOURCES - 1)) ? '0 : src + 1'b1;
        if (src_offer[port][src] && src_pick[port] == '0) begin
          src_pick[port][src] = 1'b1;
        end
      end
    end

    assign src_fit[port][SRC_LBUF] = port_open[port] &&
        (lbuf_pair ? queue_room_two_i[port] : queue_room_one_i[port]);
    assign src_fit[port][SRC_TRK] = port_open[port] && queue_room_one_i[port];
    assign src_gnt[port] = src_pick[port] & src_fit[port];
    assign queue_src_wait_o[port] = src_offer[port] & ~src_gnt[port];

    assign da_sel[port] = da_rsp_valid_i && da_rsp_i.port == PORT_W'(port);
    assign lbuf_sel[port] = src_gnt[port][SRC_LBUF];
    assign trk_sel[port] = src_gnt[port][SRC_TRK];

    // Reset to the trackers, so the line buffer has the first turn
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_src_q[port] <= SRC_TRK;
      end else if (src_gnt[port] != '0) begin
        last_src_q[port] <= lbuf_sel[port] ? SRC_LBUF : SRC_TRK;
      end
    end
  end

  assign lbuf_write_ok = |lbuf_sel;
  assign rsp_lbuf_ready_o = lbuf_capture || lbuf_write_ok;
  assign rsp_trk_ready_o = |trk_sel;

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
        trk_sel[port];

    always_comb begin
      if (da_sel[port]) begin
        queue_write_first_o[port] = da_rsp_i.rsp;
      end else if (lbuf_sel[port]) begin
        queue_write_first_o[port] = lbuf_pair ? hold_q.rsp : lbuf_rsp_i.rsp;
      end else begin
        queue_write_first_o[port] = trk_rsp_i.rsp;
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
