// Assertions on the sources of the slice response queues.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_slice_resp_ctrl_chk
  import lgn_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                                            lbuf_rsp_valid_i,
    input logic                                            rsp_lbuf_ready_o,
    input lgn_slice_rsp_t                                  lbuf_rsp_i,
    input logic                                            trk_rsp_valid_i,
    input logic                                            rsp_trk_ready_o,
    input lgn_slice_rsp_t                                  trk_rsp_i,
    input logic           [NUM_PORTS-1:0][NUM_SOURCES-1:0] queue_src_wait_o,

    // INTERNAL STATE
    input logic                                            hold_valid_q,
    input lgn_slice_rsp_t                                  hold_q,
    input logic           [NUM_PORTS-1:0]                  da_sel,
    input logic           [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_pick,
    input logic           [NUM_PORTS-1:0][NUM_SOURCES-1:0] src_gnt
);

  localparam int unsigned TURN_W = $clog2(NUM_SOURCES + 1);

  // SOURCE HANDSHAKES
  a_lbuf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_rsp_valid_i && !rsp_lbuf_ready_o |=> lbuf_rsp_valid_i && $stable(
      lbuf_rsp_i
  ));

  a_trk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rsp_valid_i && !rsp_trk_ready_o |=> trk_rsp_valid_i && $stable(
      trk_rsp_i
  ));

  // The second beat of a held line buffer response belongs to the same port.
  a_lbuf_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q && lbuf_rsp_valid_i |-> lbuf_rsp_i.rsp.last && lbuf_rsp_i.port == hold_q.port);

  a_trk_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_rsp_valid_i |-> trk_rsp_i.rsp.last);

  // SOURCE TURNS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_one_pick :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(src_pick[port]));

    a_one_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(da_sel[port] && src_gnt[port] != '0));
  end

  // A waiting source sees at most one write of each other source at its port.
  logic [NUM_SOURCES-1:0] src_waiting;
  logic [NUM_SOURCES-1:0] other_write;
  logic [NUM_SOURCES-1:0][TURN_W-1:0] passed_q;

  always_comb begin
    src_waiting = '0;
    other_write = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
        if (queue_src_wait_o[port][source]) begin
          src_waiting[source] = 1'b1;
          if ((src_gnt[port] & ~(NUM_SOURCES'(1) << source)) != '0) begin
            other_write[source] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[source] <= '0;
      end else if (!src_waiting[source]) begin
        passed_q[source] <= '0;
      end else if (other_write[source] && passed_q[source] != '1) begin
        passed_q[source] <= passed_q[source] + 1'b1;
      end
    end

    a_turn_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        passed_q[source] <= TURN_W'(NUM_SOURCES - 1));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_slice_resp_ctrl lgn_slice_resp_ctrl_chk #(
    .NUM_SOURCES(NUM_SOURCES)
) u_lgn_slice_resp_ctrl_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lbuf_rsp_valid_i(lbuf_rsp_valid_i),
    .rsp_lbuf_ready_o(rsp_lbuf_ready_o),
    .lbuf_rsp_i      (lbuf_rsp_i),
    .trk_rsp_valid_i (trk_rsp_valid_i),
    .rsp_trk_ready_o (rsp_trk_ready_o),
    .trk_rsp_i       (trk_rsp_i),
    .queue_src_wait_o(queue_src_wait_o),
    .hold_valid_q    (hold_valid_q),
    .hold_q          (hold_q),
    .da_sel          (da_sel),
    .src_pick        (src_pick),
    .src_gnt         (src_gnt)
);
