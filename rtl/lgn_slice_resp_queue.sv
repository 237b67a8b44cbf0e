// Response queue of one requester port with its reservation accounting.
module lgn_slice_resp_queue
  import lgn_pkg::*;
#(
    parameter  int unsigned DEPTH       = 10,
    parameter  int unsigned NUM_SOURCES = 2,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // WRITES
    input  logic     write_one_i,
    input  logic     write_two_i,
    input  logic     write_da_i,      // data array beat, takes a reserved entry
    input  lgn_rsp_t write_first_i,
    input  lgn_rsp_t write_second_i,
    output logic     room_one_o,
    output logic     room_two_o,

    // RESERVATIONS
    input  logic       rsv_i,
    input  logic       rel_i,
    input  logic [1:0] rel_count_i,
    output logic       rsp_tp_can_rsv_o,

    // SOURCES THAT WAIT
    input logic [NUM_SOURCES-1:0] src_wait_i,  // offered for this port and not written

    // DISTRIBUTOR
    output logic     rsp_dist_valid_o,
    output lgn_rsp_t rsp_dist_o,
    input  logic     dist_rsp_pop_i
);

  localparam int unsigned RSV_SIZE = 2;  // entries taken by one reservation
  localparam int unsigned SLACK = RSV_SIZE;  // kept free for a reservation in the same cycle
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam int unsigned CALC_W = COUNT_W + 2;
  localparam int unsigned NUM_DELTAS = 6;  // next-cycle change of used entries, -1 to +4
  localparam int unsigned DELTA_W = $clog2(NUM_DELTAS);
  // A source waits this many cycles before it withholds reservations, so that a response
  // that the queue takes within a few pops does not stall the port's reads.
  localparam int unsigned WAIT_GRACE = 16;
  localparam int unsigned GRACE_W = $clog2(WAIT_GRACE);

  typedef enum logic [1:0] {
    RSV_OPEN     = 2'd0,
    RSV_WITHHELD = 2'd1,
    RSV_HIT_TURN = 2'd2
  } rsv_state_e;

  // QUEUE STATE
  lgn_rsp_t [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] reserved_q;
  logic can_rsv_q;
  rsv_state_e rsv_state_q;
  logic [GRACE_W-1:0] grace_q;  // cycles that a source has waited in a row, up to the limit

  logic write;
  logic pop;
  logic [PTR_W-1:0] second_ptr;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr_next;
  logic [COUNT_W-1:0] count_next;
  logic [CALC_W-1:0] used;
  logic [CALC_W-1:0] reserved_calc;
  logic [CALC_W-1:0] reserved_sub;
  logic [COUNT_W-1:0] reserved_next;
  logic [CALC_W-1:0] used_base;
  logic [NUM_DELTAS-1:0] fits;
  logic [DELTA_W-1:0] delta;
  logic src_write;
  logic src_waiting;
  logic src_waited;
  rsv_state_e rsv_state_next;

  assign write = write_one_i || write_two_i;
  assign pop = dist_rsp_pop_i && (count_q != '0);

  // ROOM
  // Every source other than the data array leaves SLACK entries free, so a reservation
  // granted from last cycle's view can never be overrun in the same cycle.
  assign used = CALC_W'(count_q) + CALC_W'(reserved_q);
  assign room_one_o = used + CALC_W'(SLACK + 1) <= CALC_W'(DEPTH);
  assign room_two_o = used + CALC_W'(SLACK + 2) <= CALC_W'(DEPTH);

  // STORAGE
  assign second_ptr = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write && wr_ptr_q == PTR_W'(index)) begin
        entry_q[index] <= write_first_i;
      end else if (write_two_i && second_ptr == PTR_W'(index)) begin
        entry_q[index] <= write_second_i;
      end
    end
  end

  // POINTERS AND COUNTS
  always_comb begin
    wr_ptr_next = wr_ptr_q;
    if (write) begin
      wr_ptr_next = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
    end
    if (write_two_i) begin
      wr_ptr_next = (wr_ptr_next == LAST_PTR) ? '0 : wr_ptr_next + 1'b1;
    end
    rd_ptr_next = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
    count_next  = count_q + COUNT_W'(write_one_i) + COUNT_W'({write_two_i, 1'b0}) - COUNT_W'(pop);
  end

  // Reservations are clamped at zero so that a release that does not match a reservation
  // cannot wrap the count. The bound checker flags such a release.
  always_comb begin
    reserved_calc = CALC_W'(reserved_q);
    if (rsv_i) begin
      reserved_calc = reserved_calc + CALC_W'(RSV_SIZE);
    end
    reserved_sub = CALC_W'(write_da_i);
    if (rel_i) begin
      reserved_sub = reserved_sub + CALC_W'(rel_count_i);
    end
    reserved_next = (reserved_calc > reserved_sub) ? COUNT_W'(reserved_calc - reserved_sub) : '0;
  end

  // RESERVATION ANSWER
  // Every case of this cycle's change is compared from registers, and the change itself only
  // picks a case. A data array beat moves one entry from reserved to stored and does not
  // change the sum.
  assign used_base = used - (rel_i ? CALC_W'(rel_count_i) : '0);

  for (genvar index = 0; index < NUM_DELTAS; index++) begin : g_fits
    assign fits[index] = used_base + CALC_W'(RSV_SIZE + index) <= CALC_W'(DEPTH + 1);
  end

  assign delta = DELTA_W'(!pop) + (write_two_i ? DELTA_W'(2) : '0) +
      DELTA_W'(write_one_i && !write_da_i) + (rsv_i ? DELTA_W'(RSV_SIZE) : '0);

  // WITHHOLD
  // A response that has waited for this port stops new reservations until the line
  // buffer or the trackers have written. The reads then get one reservation before the next
  // withhold, so neither side can keep the other out.
  assign src_write = write && !write_da_i;
  assign src_waiting = src_wait_i != '0;
  assign src_waited = src_waiting && grace_q == GRACE_W'(WAIT_GRACE - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grace_q <= '0;
    end else if (!src_waiting) begin
      grace_q <= '0;
    end else if (!src_waited) begin
      grace_q <= grace_q + 1'b1;
    end
  end

  always_comb begin
    rsv_state_next = rsv_state_q;
    unique case (rsv_state_q)
      RSV_OPEN: begin
        if (src_waited) begin
          rsv_state_next = RSV_WITHHELD;
        end
      end
      RSV_WITHHELD: begin
        if (src_write) begin
          rsv_state_next = RSV_HIT_TURN;
        end
      end
      RSV_HIT_TURN: begin
        if (rsv_i) begin
          rsv_state_next = src_waited ? RSV_WITHHELD : RSV_OPEN;
        end
      end
      default: rsv_state_next = RSV_OPEN;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (write) begin
      wr_ptr_q <= wr_ptr_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      reserved_q <= '0;
      can_rsv_q <= 1'b1;
      rsv_state_q <= RSV_OPEN;
    end else begin
      count_q <= count_next;
      reserved_q <= reserved_next;
      can_rsv_q <= fits[delta] && rsv_state_next != RSV_WITHHELD;
      rsv_state_q <= rsv_state_next;
    end
  end

  assign rsp_dist_valid_o = count_q != '0;
  assign rsp_dist_o = entry_q[rd_ptr_q];
  assign rsp_tp_can_rsv_o = can_rsv_q;

endmodule
