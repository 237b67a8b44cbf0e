// Assertions on the distributor handshakes, request framing, admission and response return.
// verilator lint_off UNUSEDSIGNAL
// A checker takes whole channel structures and reads only some of their fields.
module lgn_dist_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic     [NUM_PORTS-1:0]              port_dist_req_valid_i,
    input logic     [NUM_PORTS-1:0]              dist_port_req_ready_o,
    input lgn_req_t [NUM_PORTS-1:0]              port_dist_req_i,
    input logic     [NUM_PORTS-1:0]              dist_port_rsp_valid_o,
    input logic     [NUM_PORTS-1:0]              port_dist_rsp_ready_i,
    input lgn_rsp_t [NUM_PORTS-1:0]              dist_port_rsp_o,
    input logic     [NUM_PORTS-1:0][GRANT_W-1:0] dist_port_grant_o,

    // SLICES
    input logic           [NUM_SLICES-1:0]                                 dist_slice_req_valid_o,
    input logic           [NUM_SLICES-1:0]                                 slice_dist_req_ready_i,
    input lgn_slice_req_t [NUM_SLICES-1:0]                                 dist_slice_req_o,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rsp_valid_i,
    input lgn_rsp_t       [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rsp_i,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  dist_slice_rsp_pop_o,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rej_valid_i,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  dist_slice_rej_pop_o,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_dist_rej_room_i,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] slice_dist_grant_i,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_o,
    input logic           [NUM_SLICES-1:0]                                 slice_dist_sweep_done_i,

    // INTERNAL STATE
    input logic           [ NUM_PORTS-1:0]                                 port_fifo_ready,
    input logic           [NUM_SLICES-1:0][NUM_PORTS-1:0]                  slice_req,
    input logic           [ NUM_PORTS-1:0]                                 port_pop
);

  // A refusal at the head of its slice's queue waits for at most the heads of the other
  // seven slices and two data turns of three cycles (two beats and a cycle for a late
  // second beat). A response in progress at the start leaves the run of refusals at zero,
  // so only one more data turn fits among the seven.
  localparam int unsigned REJ_WAIT_LIMIT = 13;
  localparam int unsigned REJ_WAIT_W = $clog2(REJ_WAIT_LIMIT + 1);

  // A header that competes for a slice with ready held high waits for the other seven
  // ports once each, two transfers a turn. A second beat in progress at the start belongs
  // to a port that has had its turn, so it costs no more than that turn would.
  localparam int unsigned REQ_WAIT_LIMIT = 2 * (NUM_PORTS - 1);
  localparam int unsigned REQ_WAIT_W = $clog2(REQ_WAIT_LIMIT + 2);

  logic [NUM_SLICES-1:0] slice_fire;
  logic [NUM_PORTS-1:0] port_rsp_fire;

  // Model state of the checker
  logic [NUM_SLICES-1:0] slice_open_q;
  logic [NUM_SLICES-1:0][PORT_W-1:0] slice_open_port_q;
  logic [NUM_PORTS-1:0] port_open_q;
  logic [NUM_PORTS-1:0][RID_W-1:0] port_open_rid_q;
  logic [NUM_PORTS-1:0] port_pop_open_q;
  logic [NUM_PORTS-1:0][SLICE_W-1:0] port_pop_slice_q;
  logic [NUM_SLICES-1:0] slice_load_q;  // the register took a transfer or emptied
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_room_q;

  assign slice_fire = dist_slice_req_valid_o & slice_dist_req_ready_i;

  // A port's next transfer is a header after reset and after every transfer with last.
  logic [NUM_PORTS-1:0] port_header_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_header_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_dist_req_valid_i[port] && dist_port_req_ready_o[port]) begin
          port_header_q[port] <= port_dist_req_i[port].last;
        end
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          claim_expected[slice][port][cls] = port_dist_req_valid_i[port] &&
              dist_port_req_ready_o[port] && port_header_q[port] &&
              port_dist_req_i[port].credited &&
              (slice_of_addr(port_dist_req_i[port].addr) == SLICE_W'(slice)) &&
              ((port_dist_req_i[port].opcode == OPC_READ) == (cls == int'(CLS_READ)));
        end
      end
    end
  end

  // A credited header claims at its slice in the cycle after its handshake
  a_claim_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> dist_slice_claim_o == $past(
      claim_expected
  ));
  assign port_rsp_fire = dist_port_rsp_valid_o & port_dist_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_open_q <= '0;
      slice_open_port_q <= '0;
      port_open_q <= '0;
      port_open_rid_q <= '0;
      port_pop_open_q <= '0;
      port_pop_slice_q <= '0;
      slice_load_q <= '0;
      slice_room_q <= '0;
    end else begin
      slice_load_q <= ~dist_slice_req_valid_o | slice_dist_req_ready_i;
      slice_room_q <= slice_dist_rej_room_i;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        // A slice request ends at last or at its second transfer.
        if (slice_fire[slice]) begin
          slice_open_q[slice] <= !slice_open_q[slice] && !dist_slice_req_o[slice].req.last;
          slice_open_port_q[slice] <= dist_slice_req_o[slice].port;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (dist_slice_rsp_pop_o[slice][port]) begin
            port_pop_open_q[port]  <= !slice_dist_rsp_i[slice][port].last;
            port_pop_slice_q[port] <= SLICE_W'(slice);
          end
        end
        if (port_rsp_fire[port]) begin
          port_open_q[port] <= !dist_port_rsp_o[port].last;
          port_open_rid_q[port] <= dist_port_rsp_o[port].rid;
        end
      end
    end
  end

  // RESET AND SWEEP
  a_ready_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&$past(
      slice_dist_sweep_done_i
  )) |-> dist_port_req_ready_o == '0);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    // SLICE REQUEST CHANNEL
    a_slice_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_slice_req_valid_o[slice] && !slice_dist_req_ready_i[slice] |=>
        dist_slice_req_valid_o[slice] && $stable(
        dist_slice_req_o[slice]
    ));

    // The beats of one request reach the slice together, from one port.
    a_slice_no_interleave :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slice_open_q[slice] && dist_slice_req_valid_o[slice] |->
        dist_slice_req_o[slice].port == slice_open_port_q[slice]);

    a_slice_hash :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_slice_req_valid_o[slice] && !slice_open_q[slice] |->
        slice_of_addr(
        dist_slice_req_o[slice].req.addr
    ) == SLICE_W'(slice));

    a_slice_decode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_slice_req_valid_o[slice] && !slice_open_q[slice] |->
        dist_slice_req_o[slice].decode == decode_of_header(
        dist_slice_req_o[slice].req.addr[OFFSET_W-1:0],
        dist_slice_req_o[slice].req.len,
        dist_slice_req_o[slice].req.opcode,
        dist_slice_req_o[slice].req.part
    ));

    // REQUEST ADMISSION
    // A header newly in the register was granted in the last cycle, with the slice's room
    // for its port.
    a_header_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_slice_req_valid_o[slice] && !slice_open_q[slice] && slice_load_q[slice] |->
        slice_room_q[slice][dist_slice_req_o[slice].port]);

    // The second beat takes the register in the cycle its header leaves.
    a_second_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slice_fire[slice] && !slice_open_q[slice] && !dist_slice_req_o[slice].req.last |=>
        dist_slice_req_valid_o[slice] && dist_slice_req_o[slice].port == $past(
        dist_slice_req_o[slice].port
    ));

    // Counted in the cycles in which the slice has ready and room for the waiting header
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req_wait
      logic [REQ_WAIT_W-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else if (!slice_req[slice][port] || !slice_dist_req_ready_i[slice] || port_pop[port]) begin
          wait_q <= '0;
        end else if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      a_req_wait :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          wait_q <= REQ_WAIT_W'(REQ_WAIT_LIMIT));
    end

    // RESPONSE POPS
    a_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dist_slice_rsp_pop_o[slice] & ~slice_dist_rsp_valid_i[slice]) == '0);

    a_rej_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dist_slice_rej_pop_o[slice] & ~slice_dist_rej_valid_i[slice]) == '0);

    // REFUSAL WAIT
    // Counted in the cycles in which the port's output buffer has room
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rej_wait
      logic [REJ_WAIT_W-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else if (!slice_dist_rej_valid_i[slice][port] || dist_slice_rej_pop_o[slice][port]) begin
          wait_q <= '0;
        end else if (port_fifo_ready[port] && wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      a_rej_wait :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          wait_q <= REJ_WAIT_W'(REJ_WAIT_LIMIT));
    end

  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_SLICES-1:0] port_pops;
    logic [NUM_SLICES-1:0] port_rej_pops;
    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        port_pops[slice] = dist_slice_rsp_pop_o[slice][port];
        port_rej_pops[slice] = dist_slice_rej_pop_o[slice][port];
      end
    end

    a_pop_one_per_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({port_pops, port_rej_pops}));

    // A refusal never splits the beats of a response
    a_rej_between :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_pop_open_q[port] |-> port_rej_pops == '0);

    // A port takes every beat of a response from the slice that gave its first beat.
    a_pop_same_slice :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_pop_open_q[port] && port_pops != '0 |-> port_pops[port_pop_slice_q[port]]);

    // PORT RESPONSE CHANNEL
    a_rsp_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_port_rsp_valid_o[port] && !port_dist_rsp_ready_i[port] |=>
        dist_port_rsp_valid_o[port] && $stable(
        dist_port_rsp_o[port]
    ));

    // The beats of one response stay contiguous at the port.
    a_rsp_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_open_q[port] && dist_port_rsp_valid_o[port] |->
        dist_port_rsp_o[port].rtype == RSP_DATA && dist_port_rsp_o[port].rid == port_open_rid_q[port]);

    a_rsp_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dist_port_rsp_valid_o[port] && dist_port_rsp_o[port].rtype != RSP_DATA |->
        dist_port_rsp_o[port].last);

    // GRANTS
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_grant
      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
        a_grant_delay :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dist_port_grant_o[port][slice*NUM_CLASSES+cls] ==
            $past(
            slice_dist_grant_i[slice][port][cls]
        ));
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lgn_dist lgn_dist_chk u_lgn_dist_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .port_dist_req_valid_i  (port_dist_req_valid_i),
    .dist_port_req_ready_o  (dist_port_req_ready_o),
    .port_dist_req_i        (port_dist_req_i),
    .dist_port_rsp_valid_o  (dist_port_rsp_valid_o),
    .port_dist_rsp_ready_i  (port_dist_rsp_ready_i),
    .dist_port_rsp_o        (dist_port_rsp_o),
    .dist_port_grant_o      (dist_port_grant_o),
    .dist_slice_req_valid_o (dist_slice_req_valid_o),
    .slice_dist_req_ready_i (slice_dist_req_ready_i),
    .dist_slice_req_o       (dist_slice_req_o),
    .slice_dist_rsp_valid_i (slice_dist_rsp_valid_i),
    .slice_dist_rsp_i       (slice_dist_rsp_i),
    .dist_slice_rsp_pop_o   (dist_slice_rsp_pop_o),
    .slice_dist_rej_valid_i (slice_dist_rej_valid_i),
    .dist_slice_rej_pop_o   (dist_slice_rej_pop_o),
    .slice_dist_rej_room_i  (slice_dist_rej_room_i),
    .slice_dist_grant_i     (slice_dist_grant_i),
    .dist_slice_claim_o     (dist_slice_claim_o),
    .slice_dist_sweep_done_i(slice_dist_sweep_done_i),
    .port_fifo_ready        (u_rsp.port_fifo_ready),
    .slice_req              (slice_req),
    .port_pop               (port_pop)
);
