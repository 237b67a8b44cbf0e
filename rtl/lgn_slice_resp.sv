// Slice response buffer with one queue per requester port.
module lgn_slice_resp
  import lgn_pkg::*;
#(
    // Ten entries cover a read stream of one beat per cycle from one slice to one port,
    // which keeps about nine entries reserved or stored between T0 and the pop.
    parameter  int unsigned DEPTH   = 10,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni, // the bound checker also samples it in disable iff
    // verilator lint_on SYNCASYNCNET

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

  localparam int unsigned RSV_SIZE = 2;  // entries taken by one reservation
  localparam int unsigned SLACK = RSV_SIZE;  // kept free for a reservation in the same cycle
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam int unsigned CALC_W = COUNT_W + 2;
  localparam int unsigned NUM_DELTAS = 6;  // next-cycle change of used entries, -1 to +4
  localparam int unsigned DELTA_W = $clog2(NUM_DELTAS);

  // QUEUE STATE
  lgn_rsp_t [NUM_PORTS-1:0][DEPTH-1:0] entry_q;
  logic [NUM_PORTS-1:0][PTR_W-1:0] wr_ptr_q;
  logic [NUM_PORTS-1:0][PTR_W-1:0] rd_ptr_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] reserved_q;
  logic [NUM_PORTS-1:0] da_open_q;
  logic [NUM_PORTS-1:0] can_rsv_q;

  // DELAYED RELEASE
  logic rel_valid_q;
  logic [PORT_W-1:0] rel_port_q;
  logic [1:0] rel_count_q;

  // LINE BUFFER PAIR HOLD
  logic hold_valid_q;
  lgn_slice_rsp_t hold_q;

  // WRITE SELECTION
  logic [NUM_PORTS-1:0] room_one;
  logic [NUM_PORTS-1:0] room_two;
  logic [NUM_PORTS-1:0] port_open;
  logic [NUM_PORTS-1:0] da_sel;
  logic [NUM_PORTS-1:0] lbuf_sel;
  logic [NUM_PORTS-1:0] trk_sel;
  logic [NUM_PORTS-1:0] ing_sel;
  logic lbuf_pair;
  logic lbuf_capture;
  logic lbuf_write_ok;
  logic [PORT_W-1:0] lbuf_port;
  logic [NUM_PORTS-1:0] write_one;
  logic [NUM_PORTS-1:0] write_two;
  lgn_rsp_t [NUM_PORTS-1:0] write_first;
  logic [NUM_PORTS-1:0] pop;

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

  // ROOM
  // Every source other than the data array leaves SLACK entries free, so a reservation
  // granted from last cycle's view can never be overrun in the same cycle.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_room
    logic [CALC_W-1:0] used;
    assign used = CALC_W'(count_q[port]) + CALC_W'(reserved_q[port]);
    assign room_one[port] = used + CALC_W'(SLACK + 1) <= CALC_W'(DEPTH);
    assign room_two[port] = used + CALC_W'(SLACK + 2) <= CALC_W'(DEPTH);
    assign port_open[port] = !da_open_q[port] && !(da_rsp_valid_i && da_rsp_i.port == PORT_W'(port));
  end

  // SOURCE SELECTION
  // The data array never waits. The line buffer goes next, then trackers, then ingress.
  // A two-beat line buffer response is held until both beats are in hand and then written
  // in one cycle, so it cannot interleave with data array beats of its port.
  assign lbuf_pair = hold_valid_q;
  assign lbuf_port = hold_valid_q ? hold_q.port : lbuf_rsp_i.port;
  assign lbuf_capture = lbuf_rsp_valid_i && !hold_valid_q && !lbuf_rsp_i.rsp.last;
  assign lbuf_write_ok = lbuf_rsp_valid_i && !lbuf_capture && port_open[lbuf_port] &&
      (lbuf_pair ? room_two[lbuf_port] : room_one[lbuf_port]);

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
    if (trk_rsp_valid_i && port_open[trk_rsp_i.port] && room_one[trk_rsp_i.port] &&
        !lbuf_sel[trk_rsp_i.port]) begin
      trk_sel[trk_rsp_i.port] = 1'b1;
    end
    if (ing_rsp_valid_i && port_open[ing_rsp_i.port] && room_one[ing_rsp_i.port] &&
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

  // QUEUES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    logic [     PTR_W-1:0] wr_ptr_next;
    logic [     PTR_W-1:0] rd_ptr_next;
    logic [   COUNT_W-1:0] count_next;
    logic [    CALC_W-1:0] reserved_calc;
    logic [    CALC_W-1:0] reserved_sub;
    logic [   COUNT_W-1:0] reserved_next;
    logic                  rel_here;
    logic [    CALC_W-1:0] used_base;
    logic [NUM_DELTAS-1:0] fits;
    logic [   DELTA_W-1:0] delta;

    assign write_two[port] = lbuf_sel[port] && lbuf_pair;
    assign write_one[port] = da_sel[port] || (lbuf_sel[port] && !lbuf_pair) || trk_sel[port] ||
        ing_sel[port];
    assign pop[port] = dist_rsp_pop_i[port] && (count_q[port] != '0);

    always_comb begin
      if (da_sel[port]) begin
        write_first[port] = da_rsp_i.rsp;
      end else if (lbuf_sel[port]) begin
        write_first[port] = lbuf_pair ? hold_q.rsp : lbuf_rsp_i.rsp;
      end else if (trk_sel[port]) begin
        write_first[port] = trk_rsp_i.rsp;
      end else begin
        write_first[port] = ing_rsp_i.rsp;
      end
    end

    // Storage
    for (genvar index = 0; index < DEPTH; index++) begin : g_entry
      logic [PTR_W-1:0] second_ptr;
      assign second_ptr = (wr_ptr_q[port] == LAST_PTR) ? '0 : wr_ptr_q[port] + 1'b1;

      always_ff @(posedge clk_i) begin
        if ((write_one[port] || write_two[port]) && wr_ptr_q[port] == PTR_W'(index)) begin
          entry_q[port][index] <= write_first[port];
        end else if (write_two[port] && second_ptr == PTR_W'(index)) begin
          entry_q[port][index] <= lbuf_rsp_i.rsp;
        end
      end
    end

    // Pointers and counts
    always_comb begin
      wr_ptr_next = wr_ptr_q[port];
      if (write_one[port] || write_two[port]) begin
        wr_ptr_next = (wr_ptr_q[port] == LAST_PTR) ? '0 : wr_ptr_q[port] + 1'b1;
      end
      if (write_two[port]) begin
        wr_ptr_next = (wr_ptr_next == LAST_PTR) ? '0 : wr_ptr_next + 1'b1;
      end
      rd_ptr_next = (rd_ptr_q[port] == LAST_PTR) ? '0 : rd_ptr_q[port] + 1'b1;
      count_next = count_q[port] + COUNT_W'(write_one[port]) + COUNT_W'({write_two[port], 1'b0}) -
          COUNT_W'(pop[port]);
    end

    // Reservations are clamped at zero so that a release that does not match a reservation
    // cannot wrap the count. The bound checker flags such a release.
    always_comb begin
      reserved_calc = CALC_W'(reserved_q[port]);
      if (tp_rsp_rsv_valid_i && tp_rsp_rsv_port_i == PORT_W'(port)) begin
        reserved_calc = reserved_calc + CALC_W'(RSV_SIZE);
      end
      reserved_sub = CALC_W'(da_sel[port]);
      if (rel_here) begin
        reserved_sub = reserved_sub + CALC_W'(rel_count_q);
      end
      reserved_next = (reserved_calc > reserved_sub) ? COUNT_W'(reserved_calc - reserved_sub) : '0;
    end

    // Room for a reservation next cycle. Every case of this cycle's change is compared from
    // registers, and the change itself only picks a case. A data array beat moves one entry
    // from reserved to stored and does not change the sum.
    assign rel_here = rel_valid_q && rel_port_q == PORT_W'(port);
    assign used_base = CALC_W'(count_q[port]) + CALC_W'(reserved_q[port]) -
        (rel_here ? CALC_W'(rel_count_q) : '0);

    for (genvar index = 0; index < NUM_DELTAS; index++) begin : g_fits
      assign fits[index] = used_base + CALC_W'(RSV_SIZE + index) <= CALC_W'(DEPTH + 1);
    end

    assign delta = DELTA_W'(!pop[port]) + (write_two[port] ? DELTA_W'(2) : '0) +
        DELTA_W'(write_one[port] && !da_sel[port]) +
        ((tp_rsp_rsv_valid_i && tp_rsp_rsv_port_i == PORT_W'(port)) ? DELTA_W'(RSV_SIZE) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[port] <= '0;
      end else if (write_one[port] || write_two[port]) begin
        wr_ptr_q[port] <= wr_ptr_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q[port] <= '0;
      end else if (pop[port]) begin
        rd_ptr_q[port] <= rd_ptr_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[port] <= '0;
        reserved_q[port] <= '0;
        can_rsv_q[port] <= 1'b1;
      end else begin
        count_q[port] <= count_next;
        reserved_q[port] <= reserved_next;
        can_rsv_q[port] <= fits[delta];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        da_open_q[port] <= 1'b0;
      end else if (da_sel[port]) begin
        da_open_q[port] <= !da_rsp_i.rsp.last;
      end
    end

    assign rsp_dist_valid_o[port] = count_q[port] != '0;
    assign rsp_dist_o[port] = entry_q[port][rd_ptr_q[port]];
    assign rsp_tp_can_rsv_o[port] = can_rsv_q[port];
  end

endmodule
