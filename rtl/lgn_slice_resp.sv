// Slice response buffer with one queue per requester port.
module lgn_slice_resp
  import lgn_pkg::*;
#(
    // Ten entries cover a read stream of one beat per cycle from one slice to one port,
    // which keeps about nine entries reserved or stored between T0 and the pop.
    parameter int unsigned DEPTH = 10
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
    input  logic                 tp_rsp_rsv_valid_i,
    input  logic [   PORT_W-1:0] tp_rsp_rsv_port_i,
    input  logic                 tp_rsp_rel_valid_i,
    input  logic [   PORT_W-1:0] tp_rsp_rel_port_i,
    input  logic [          1:0] tp_rsp_rel_count_i,
    output logic [NUM_PORTS-1:0] rsp_tp_can_rsv_o,

    // DISTRIBUTOR
    output logic     [NUM_PORTS-1:0] rsp_dist_valid_o,
    output lgn_rsp_t [NUM_PORTS-1:0] rsp_dist_o,
    input  logic     [NUM_PORTS-1:0] dist_rsp_pop_i
);

  localparam int unsigned NUM_SOURCES = 2;  // line buffer and trackers

  logic     [NUM_PORTS-1:0]                  queue_write_one;
  logic     [NUM_PORTS-1:0]                  queue_write_two;
  logic     [NUM_PORTS-1:0]                  queue_write_da;
  lgn_rsp_t [NUM_PORTS-1:0]                  queue_write_first;
  lgn_rsp_t                                  queue_write_second;
  logic     [NUM_PORTS-1:0]                  queue_room_one;
  logic     [NUM_PORTS-1:0]                  queue_room_two;
  logic     [NUM_PORTS-1:0]                  queue_rsv;
  logic     [NUM_PORTS-1:0]                  queue_rel;
  logic     [          1:0]                  queue_rel_count;
  logic     [NUM_PORTS-1:0][NUM_SOURCES-1:0] queue_src_wait;

  lgn_slice_resp_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .da_rsp_valid_i      (da_rsp_valid_i),
      .da_rsp_i            (da_rsp_i),
      .lbuf_rsp_valid_i    (lbuf_rsp_valid_i),
      .rsp_lbuf_ready_o    (rsp_lbuf_ready_o),
      .lbuf_rsp_i          (lbuf_rsp_i),
      .trk_rsp_valid_i     (trk_rsp_valid_i),
      .rsp_trk_ready_o     (rsp_trk_ready_o),
      .trk_rsp_i           (trk_rsp_i),
      .tp_rsp_rsv_valid_i  (tp_rsp_rsv_valid_i),
      .tp_rsp_rsv_port_i   (tp_rsp_rsv_port_i),
      .tp_rsp_rel_valid_i  (tp_rsp_rel_valid_i),
      .tp_rsp_rel_port_i   (tp_rsp_rel_port_i),
      .tp_rsp_rel_count_i  (tp_rsp_rel_count_i),
      .queue_write_one_o   (queue_write_one),
      .queue_write_two_o   (queue_write_two),
      .queue_write_da_o    (queue_write_da),
      .queue_write_first_o (queue_write_first),
      .queue_write_second_o(queue_write_second),
      .queue_room_one_i    (queue_room_one),
      .queue_room_two_i    (queue_room_two),
      .queue_rsv_o         (queue_rsv),
      .queue_rel_o         (queue_rel),
      .queue_rel_count_o   (queue_rel_count),
      .queue_src_wait_o    (queue_src_wait)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    lgn_slice_resp_queue #(
        .DEPTH      (DEPTH),
        .NUM_SOURCES(NUM_SOURCES)
    ) u_queue (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .write_one_i     (queue_write_one[port]),
        .write_two_i     (queue_write_two[port]),
        .write_da_i      (queue_write_da[port]),
        .write_first_i   (queue_write_first[port]),
        .write_second_i  (queue_write_second),
        .room_one_o      (queue_room_one[port]),
        .room_two_o      (queue_room_two[port]),
        .rsv_i           (queue_rsv[port]),
        .rel_i           (queue_rel[port]),
        .rel_count_i     (queue_rel_count),
        .rsp_tp_can_rsv_o(rsp_tp_can_rsv_o[port]),
        .src_wait_i      (queue_src_wait[port]),
        .rsp_dist_valid_o(rsp_dist_valid_o[port]),
        .rsp_dist_o      (rsp_dist_o[port]),
        .dist_rsp_pop_i  (dist_rsp_pop_i[port])
    );
  end

endmodule
