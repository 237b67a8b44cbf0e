// Fixed traffic that leaves a slice busy before the free cycles of a proof begin.
module lgn_slice_script_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 4,
    parameter int unsigned FIRST = 12,  // first cycle after the sweep
    parameter int unsigned MEM_DELAY = 1,  // cycles from an AR or the last W to its answer
    parameter int unsigned T_READ = 40,  // cycles after FIRST of the late requests
    parameter int unsigned T_FAIL = 44,
    parameter int unsigned T_WRITE = 46,
    parameter int unsigned T_EVICT = 62,
    parameter int unsigned T_RETRY = 63,
    parameter int unsigned T_END = 62  // interval end, draining partition 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [6:0] cycle_i,

    // DISTRIBUTOR
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output lgn_slice_req_t                 req_o,
    input  logic           [NUM_PORTS-1:0] rsp_valid_i,
    input  lgn_rsp_t       [NUM_PORTS-1:0] rsp_i,
    output logic           [NUM_PORTS-1:0] rsp_pop_o,
    input  logic           [NUM_PORTS-1:0] rej_valid_i,
    output logic           [NUM_PORTS-1:0] rej_pop_o,
    input  logic           [NUM_PORTS-1:0] rej_room_i,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_o,

    // AXI4 MEMORY
    input  logic        ar_valid_i,
    input  lgn_axi_ax_t ar_i,
    input  logic        aw_valid_i,
    input  lgn_axi_ax_t aw_i,
    input  logic        w_valid_i,
    input  lgn_axi_w_t  w_i,
    output logic        ready_o,
    output logic        r_valid_o,
    input  logic        r_ready_i,
    output lgn_axi_r_t  r_o,
    output logic        b_valid_o,
    input  logic        b_ready_i,
    output lgn_axi_b_t  b_o,

    // REGISTERS
    output lgn_part_cfg_t cfg_o,
    output logic          end_interval_o
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned DEPTH = 8;
  localparam int unsigned SLOT_W = $clog2(DEPTH);

  // REQUEST TABLE
  // One transfer an entry, sent in order and each not before its cycle: port, opcode,
  // line (tag and set), rid, and whether it is the first or second transfer of a write
  // that fills a whole line.
  typedef struct packed {
    logic              valid;
    logic [6:0]        cycle;
    logic [PORT_W-1:0] port;
    lgn_opcode_e       opcode;
    logic [2:0]        tag;
    logic [1:0]        set;
    logic [PART_W-1:0] part;
    logic [RID_W-1:0]  rid;
    logic              second;
    logic              more;
  } step_t;

  logic  [4:0] index_q;
  step_t       entry;

  always_comb begin
    unique case (index_q)
      // a dirty line in set 0, in the only way that partitions 0 and 1 may use there, and
      // clean lines in sets 1 and 2, all of partition 0
      5'd0: entry = '{1'b1, 7'd0, 3'd1, OPC_WRITE, 3'd1, 2'd0, 4'd0, 8'd0, 1'b0, 1'b1};
      5'd1: entry = '{1'b1, 7'd0, 3'd1, OPC_WRITE, 3'd1, 2'd0, 4'd0, 8'd0, 1'b1, 1'b0};
      5'd2: entry = '{1'b1, 7'd0, 3'd0, OPC_READ, 3'd0, 2'd1, 4'd0, 8'd1, 1'b0, 1'b0};
      5'd3: entry = '{1'b1, 7'd0, 3'd0, OPC_READ, 3'd0, 2'd2, 4'd0, 8'd2, 1'b0, 1'b0};
      // partition 1: a read, a failed fill, a write, the eviction of the dirty line and a
      // read retried because the read class is full
      5'd4: entry = '{1'b1, 7'(T_READ), 3'd0, OPC_READ, 3'd2, 2'd3, 4'd1, 8'd0, 1'b0, 1'b0};
      5'd5: entry = '{1'b1, 7'(T_FAIL), 3'd0, OPC_READ, 3'd7, 2'd1, 4'd1, 8'd3, 1'b0, 1'b0};
      5'd6: entry = '{1'b1, 7'(T_WRITE), 3'd1, OPC_WRITE, 3'd3, 2'd2, 4'd1, 8'd1, 1'b0, 1'b1};
      5'd7: entry = '{1'b1, 7'(T_WRITE), 3'd1, OPC_WRITE, 3'd3, 2'd2, 4'd1, 8'd1, 1'b1, 1'b0};
      5'd8: entry = '{1'b1, 7'(T_EVICT), 3'd0, OPC_READ, 3'd2, 2'd0, 4'd1, 8'd4, 1'b0, 1'b0};
      5'd9: entry = '{1'b1, 7'(T_RETRY), 3'd0, OPC_READ, 3'd4, 2'd2, 4'd1, 8'd5, 1'b0, 1'b0};
      default: entry = '0;
    endcase
  end

  // REQUESTS
  // A credited header is claimed in the first cycle that it is due and offered from the
  // next, as the distributor claims at the port handshake ahead of the slice. A header is
  // first offered only after a cycle with refusal room for its port, as the distributor
  // grants it, and then held until taken.
  logic [6:0]           now;
  logic                 due;
  logic                 offer;
  logic                 credited_header;
  logic                 claimed_q;
  logic                 held_q;
  logic [NUM_PORTS-1:0] room_q;

  assign now   = cycle_i - 7'(FIRST);
  assign due   = cycle_i >= 7'(FIRST) && entry.valid && now >= entry.cycle;
  assign credited_header = !entry.second && req_o.req.credited;
  assign offer = due && (!credited_header || claimed_q) &&
      (entry.second || held_q || room_q[entry.port]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      room_q <= '0;
    end else begin
      held_q <= offer && !req_ready_i;
      room_q <= rej_room_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (offer && req_ready_i) begin
      index_q <= index_q + 5'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= 1'b0;
    end else if (offer && req_ready_i) begin
      claimed_q <= 1'b0;
    end else if (due && credited_header) begin
      claimed_q <= 1'b1;
    end
  end

  always_comb begin
    claim_o = '0;
    claim_o[entry.port][entry.opcode != OPC_READ] = due && credited_header && !claimed_q;
  end

  assign req_valid_o = offer;

  always_comb begin
    req_o = '0;
    req_o.port = entry.port;
    req_o.req.addr = ADDR_W'({entry.tag, entry.set[SET_W-1:0]}) << OFFSET_W;
    req_o.req.len = LEN_W'(63);
    req_o.req.opcode = entry.opcode;
    req_o.req.part = PART_ID_W'(entry.part);
    req_o.req.rid = entry.rid;
    req_o.req.strb = '1;
    req_o.req.last = !entry.more;
    if (!entry.second) begin
      req_o.decode = decode_of_header('0, LEN_W'(63), entry.opcode, PART_ID_W'(entry.part));
    end
  end

  // RESPONSES
  // Every port takes one lane a cycle, as the distributor does: a refusal between data
  // responses and ahead of a waiting one, except that after REJ_RUN refusals in a row the
  // data response goes first.
  localparam int unsigned REJ_RUN = 4;

  logic [NUM_PORTS-1:0]      rsp_lock_q;
  logic [NUM_PORTS-1:0][2:0] rej_run_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign rej_pop_o[port] = rej_valid_i[port] && !rsp_lock_q[port] &&
        !(rsp_valid_i[port] && rej_run_q[port] == 3'(REJ_RUN));
    assign rsp_pop_o[port] = rsp_valid_i[port] && !rej_pop_o[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_lock_q[port] <= 1'b0;
        rej_run_q[port]  <= '0;
      end else if (rsp_pop_o[port]) begin
        rsp_lock_q[port] <= !rsp_i[port].last;
        rej_run_q[port]  <= '0;
      end else if (rej_pop_o[port] && rej_run_q[port] != 3'(REJ_RUN)) begin
        rej_run_q[port] <= rej_run_q[port] + 3'd1;
      end
    end
  end

  // MEMORY
  // Reads and writes are answered in order, MEM_DELAY cycles after the AR or the last W
  // beat. Reads of tag 7 fail with SLVERR.
  logic [DEPTH-1:0][AXI_ID_W-1:0] rd_id_q;
  logic [DEPTH-1:0][         6:0] rd_due_q;
  logic [DEPTH-1:0]               rd_fail_q;
  logic [ SLOT_W:0]               rd_count_q;
  logic                           rd_beat_q;
  logic [DEPTH-1:0][AXI_ID_W-1:0] wr_id_q;
  logic [DEPTH-1:0][         6:0] wr_due_q;
  logic [ SLOT_W:0]               wr_count_q;
  logic [ SLOT_W:0]               aw_count_q;
  logic                           rd_take;
  logic                           wr_take;

  assign ready_o   = 1'b1;
  assign r_valid_o = rd_count_q != '0 && rd_due_q[0] <= cycle_i;
  assign b_valid_o = wr_count_q != '0 && wr_count_q <= aw_count_q && wr_due_q[0] <= cycle_i;
  assign rd_take   = r_valid_o && r_ready_i && rd_beat_q;
  assign wr_take   = b_valid_o && b_ready_i;

  always_comb begin
    r_o      = '0;
    r_o.id   = rd_id_q[0];
    r_o.resp = rd_fail_q[0] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    r_o.last = rd_beat_q;
    b_o      = '0;
    b_o.id   = wr_id_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_id_q    <= '0;
      rd_due_q   <= '0;
      rd_fail_q  <= '0;
      rd_count_q <= '0;
      rd_beat_q  <= 1'b0;
      wr_id_q    <= '0;
      wr_due_q   <= '0;
      wr_count_q <= '0;
      aw_count_q <= '0;
    end else begin
      // reads
      if (r_valid_o && r_ready_i) begin
        rd_beat_q <= !rd_beat_q;
      end
      if (rd_take) begin
        for (int slot = 0; slot < DEPTH - 1; slot++) begin
          rd_id_q[slot]   <= rd_id_q[slot+1];
          rd_due_q[slot]  <= rd_due_q[slot+1];
          rd_fail_q[slot] <= rd_fail_q[slot+1];
        end
      end
      if (ar_valid_i) begin
        rd_id_q[rd_count_q-(rd_take?1 : 0)]   <= ar_i.id;
        rd_due_q[rd_count_q-(rd_take?1 : 0)]  <= cycle_i + 7'(MEM_DELAY);
        rd_fail_q[rd_count_q-(rd_take?1 : 0)] <= ar_i.addr[OFFSET_W+SET_W+:3] == 3'd7;
      end
      rd_count_q <= rd_count_q + (ar_valid_i ? 1 : 0) - (rd_take ? 1 : 0);

      // writes: the B waits for the last W beat of its burst
      if (wr_take) begin
        for (int slot = 0; slot < DEPTH - 1; slot++) begin
          wr_id_q[slot]  <= wr_id_q[slot+1];
          wr_due_q[slot] <= wr_due_q[slot+1];
        end
      end
      if (aw_valid_i) begin
        wr_id_q[aw_count_q-(wr_take?1 : 0)] <= aw_i.id;
      end
      if (w_valid_i && w_i.last) begin
        wr_due_q[wr_count_q-(wr_take?1 : 0)] <= cycle_i + 7'(MEM_DELAY);
      end
      aw_count_q <= aw_count_q + (aw_valid_i ? 1 : 0) - (wr_take ? 1 : 0);
      wr_count_q <= wr_count_q + (w_valid_i && w_i.last ? 1 : 0) - (wr_take ? 1 : 0);
    end
  end

  // REGISTERS
  // Partitions 0 and 1 may use way 0 only, so their lines of one set replace each other
  always_comb begin
    cfg_o               = '0;
    cfg_o.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX);
    cfg_o.way_mask      = '1;
    cfg_o.way_mask[0]   = NUM_WAYS'(1);
    cfg_o.way_mask[1]   = NUM_WAYS'(1);
    cfg_o.quota         = '1;
    if (cycle_i >= 7'(FIRST + T_END)) begin
      cfg_o.quota[0] = '0;
      cfg_o.quota[1] = QUOTA_W'(4);
    end
  end

  assign end_interval_o = cycle_i == 7'(FIRST + T_END);

endmodule
