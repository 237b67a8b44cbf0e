// Legal neighbours of one slice: distributor, registers, maintenance commands and AXI memory.
module lgn_slice_env_fv
  import lgn_pkg::*;
#(
    parameter int unsigned WAYS = NUM_WAYS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic script_i,  // the fixed traffic drives the neighbours

    // DISTRIBUTOR
    input logic                                            dist_slice_req_valid_i,
    input logic                                            slice_dist_req_ready_o,
    input lgn_slice_req_t                                  dist_slice_req_i,
    input logic           [NUM_PORTS-1:0]                  slice_dist_rsp_valid_o,
    input lgn_rsp_t       [NUM_PORTS-1:0]                  slice_dist_rsp_o,
    input logic           [NUM_PORTS-1:0]                  dist_slice_rsp_pop_i,
    input logic           [NUM_PORTS-1:0]                  slice_dist_rej_valid_o,
    input logic           [NUM_PORTS-1:0]                  dist_slice_rej_pop_i,
    input logic           [NUM_PORTS-1:0]                  slice_dist_rej_room_o,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] dist_slice_claim_i,

    // AXI4 MEMORY
    input logic        slice_mem_r_ready_o,
    input logic        mem_slice_r_valid_i,
    input lgn_axi_r_t  mem_slice_r_i,
    input logic        slice_mem_b_ready_o,
    input logic        mem_slice_b_valid_i,
    input lgn_axi_b_t  mem_slice_b_i,

    // REGISTERS
    input lgn_part_cfg_t regs_slice_cfg_i,
    input logic          regs_slice_end_interval_i,
    input logic          regs_slice_mt_valid_i,
    input lgn_mt_cmd_t   regs_slice_mt_cmd_i,
    input logic          slice_regs_mt_done_o,
    input logic          slice_regs_sweep_done_o,
    input logic          regs_slice_cnt_valid_i,
    input lgn_cnt_req_t  regs_slice_cnt_req_i,
    input logic          slice_regs_cnt_valid_o
);

  // PAST VALUES
  logic           req_wait_q;
  lgn_slice_req_t req_q;
  logic           second_q;  // the next transfer is the second of a request
  logic [PORT_W-1:0] second_port_q;
  logic [$clog2(NUM_PORTS*NUM_CLASSES)-1:0] credit_pair_q;  // pair and credit of the header
  logic           credited_q;
  logic [NUM_PORTS-1:0] rsp_lock_q;  // the port has taken the first beat of a data response
  logic [NUM_PORTS-1:0] rej_room_q;
  logic           r_wait_q;
  lgn_axi_r_t     r_q;
  logic           b_wait_q;
  lgn_axi_b_t     b_q;
  logic           swept_q;
  logic           mt_busy_q;
  logic           mt_done_q;
  lgn_mt_cmd_t    mt_cmd_q;
  logic           cnt_busy_q;
  lgn_cnt_req_t   cnt_req_q;

  // CLAIMS AHEAD OF CREDITED REQUESTS
  // Claims of each port and class that no credited request at the slice has used yet. The
  // count drops when the request completes, as the slice's claim queue does.
  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned CLAIM_DEPTH = DIST_PORT_DEPTH + 1;
  localparam int unsigned CLAIM_COUNT_W = $clog2(CLAIM_DEPTH + 1);

  logic [NUM_PAIRS-1:0][CLAIM_COUNT_W-1:0] claim_count_q;
  logic [NUM_PAIRS-1:0]                    claim;
  logic [NUM_PAIRS-1:0]                    claim_use;
  logic [NUM_PAIRS-1:0][CLAIM_COUNT_W-1:0] claim_kept;
  logic                                    req_header;
  logic                                    req_complete;
  logic [$clog2(NUM_PAIRS)-1:0]            req_pair;
  logic                                    req_credited;

  assign req_header = dist_slice_req_valid_i && !second_q;
  assign req_complete = dist_slice_req_valid_i && slice_dist_req_ready_o &&
      (second_q || dist_slice_req_i.req.last);
  assign req_pair = second_q ? credit_pair_q : {dist_slice_req_i.port,
      dist_slice_req_i.req.opcode != OPC_READ};
  assign req_credited = second_q ? credited_q : dist_slice_req_i.req.credited;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      claim[pair] = dist_slice_claim_i[pair/NUM_CLASSES][pair%NUM_CLASSES];
      claim_use[pair] = req_complete && req_credited && (req_pair == pair) &&
          (claim_count_q[pair] != '0);
      claim_kept[pair] = claim_count_q[pair] - CLAIM_COUNT_W'(claim_use[pair]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q    <= 1'b0;
      req_q         <= '0;
      second_q      <= 1'b0;
      second_port_q <= '0;
      credit_pair_q <= '0;
      credited_q    <= 1'b0;
      claim_count_q <= '0;
      rsp_lock_q    <= '0;
      rej_room_q    <= '0;
      r_wait_q      <= 1'b0;
      r_q           <= '0;
      b_wait_q      <= 1'b0;
      b_q           <= '0;
      swept_q       <= 1'b0;
      mt_busy_q     <= 1'b0;
      mt_done_q     <= 1'b0;
      mt_cmd_q      <= '0;
      cnt_busy_q    <= 1'b0;
      cnt_req_q     <= '0;
    end else begin
      req_wait_q <= dist_slice_req_valid_i && !slice_dist_req_ready_o;
      req_q      <= dist_slice_req_i;
      if (dist_slice_req_valid_i && slice_dist_req_ready_o) begin
        second_q      <= !second_q && !dist_slice_req_i.req.last;
        second_port_q <= dist_slice_req_i.port;
        if (!second_q) begin
          credit_pair_q <= req_pair;
          credited_q    <= dist_slice_req_i.req.credited;
        end
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        claim_count_q[pair] <= claim_kept[pair] + CLAIM_COUNT_W'(claim[pair]);
      end
      rej_room_q <= slice_dist_rej_room_o;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (dist_slice_rsp_pop_i[port]) begin
          rsp_lock_q[port] <= !slice_dist_rsp_o[port].last;
        end
      end
      r_wait_q <= mem_slice_r_valid_i && !slice_mem_r_ready_o;
      r_q      <= mem_slice_r_i;
      b_wait_q <= mem_slice_b_valid_i && !slice_mem_b_ready_o;
      b_q      <= mem_slice_b_i;
      swept_q  <= slice_regs_sweep_done_o;
      mt_done_q <= slice_regs_mt_done_o;
      if (regs_slice_mt_valid_i) begin
        mt_busy_q <= 1'b1;
        mt_cmd_q  <= regs_slice_mt_cmd_i;
      end else if (slice_regs_mt_done_o && !mt_done_q) begin
        mt_busy_q <= 1'b0;
      end
      if (regs_slice_cnt_valid_i) begin
        cnt_busy_q <= 1'b1;
        cnt_req_q  <= regs_slice_cnt_req_i;
      end else if (slice_regs_cnt_valid_o) begin
        cnt_busy_q <= 1'b0;
      end
    end
  end

  // RULES
  // While the fixed traffic of the busy start drives the neighbours, each rule is asserted
  // on it, so that Yosys checks the script in the simulated cycles. Once the neighbours are
  // free the rules are assumptions.
`define LGN_RULE(rule) begin if (script_i) assert (rule); else assume (rule); end

  always_comb begin
    if (!rst_ni) begin
      // Reset holds every neighbour in reset too, so nothing is offered
      `LGN_RULE(!dist_slice_req_valid_i);
      `LGN_RULE(!mem_slice_r_valid_i);
      `LGN_RULE(!mem_slice_b_valid_i);
      `LGN_RULE(!regs_slice_mt_valid_i);
      `LGN_RULE(!regs_slice_cnt_valid_i);
      `LGN_RULE(!regs_slice_end_interval_i);
      `LGN_RULE(dist_slice_claim_i == '0);
    end else begin
      // DISTRIBUTOR
      // The request register holds valid and payload until the slice takes them
      if (req_wait_q) begin
        `LGN_RULE(dist_slice_req_valid_i);
        `LGN_RULE(dist_slice_req_i == req_q);
      end
      // Ports stay closed until the distributor has seen the sweep done
      if (!swept_q) begin
        `LGN_RULE(!dist_slice_req_valid_i);
      end
      // At most two transfers of a request reach the slice, back to back from one port. The
      // payload is read only with valid.
      if (second_q && dist_slice_req_valid_i) begin
        `LGN_RULE(dist_slice_req_i.port == second_port_q);
      end
      // A new header was granted in the cycle before, and only while the slice had room
      // to refuse it. A held header and a second transfer need no room.
      if (req_header && !req_wait_q) begin
        `LGN_RULE(rej_room_q[dist_slice_req_i.port]);
      end
      // The header's fields are decoded before the distributor's slice register
      if (!second_q && dist_slice_req_valid_i) begin
        `LGN_RULE(dist_slice_req_i.decode == decode_of_header(
            dist_slice_req_i.req.addr[OFFSET_W-1:0],
            dist_slice_req_i.req.len,
            dist_slice_req_i.req.opcode,
            dist_slice_req_i.req.part
        ));
      end
      // Every credited header was claimed in an earlier cycle, and the slice queues at
      // most CLAIM_DEPTH claims of a port and class
      if (req_header && dist_slice_req_i.req.credited) begin
        `LGN_RULE(claim_count_q[req_pair] != '0);
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (claim[pair]) begin
          `LGN_RULE(claim_kept[pair] < CLAIM_COUNT_W'(CLAIM_DEPTH));
        end
      end
      // A port takes a response beat or a refusal only from a queue that offers one
      `LGN_RULE((dist_slice_rsp_pop_i & ~slice_dist_rsp_valid_o) == '0);
      `LGN_RULE((dist_slice_rej_pop_i & ~slice_dist_rej_valid_o) == '0);
      // A port takes one of its two lanes a cycle, and no refusal between the two beats
      // of a data response
      `LGN_RULE((dist_slice_rsp_pop_i & dist_slice_rej_pop_i) == '0);
      `LGN_RULE((dist_slice_rej_pop_i & rsp_lock_q) == '0);

      // AXI4 MEMORY
      // R and B hold valid and payload until taken. Any ID, response and data may come,
      // because stray beats and responses are legal input.
      if (r_wait_q) begin
        `LGN_RULE(mem_slice_r_valid_i);
        `LGN_RULE(mem_slice_r_i == r_q);
      end
      if (b_wait_q) begin
        `LGN_RULE(mem_slice_b_valid_i);
        `LGN_RULE(mem_slice_b_i == b_q);
      end

      // REGISTERS
      // Refused writes never reach the slice, so the interval length is 4 to 24 and no way
      // mask is empty. A mask is read only in its low WAYS bits here.
      `LGN_RULE(regs_slice_cfg_i.interval_log2 >= INTERVAL_LOG2_W'(INTERVAL_LOG2_MIN));
      `LGN_RULE(regs_slice_cfg_i.interval_log2 <= INTERVAL_LOG2_W'(INTERVAL_LOG2_MAX));
      for (int part = 0; part < NUM_PARTS; part++) begin
        `LGN_RULE(regs_slice_cfg_i.way_mask[part][WAYS-1:0] != '0);
      end
      // A command starts only when the last one has finished, with a legal op and scope,
      // and the registers hold it unchanged meanwhile
      if (mt_busy_q) begin
        `LGN_RULE(!regs_slice_mt_valid_i);
        `LGN_RULE(regs_slice_mt_cmd_i == mt_cmd_q);
      end
      if (regs_slice_mt_valid_i) begin
        `LGN_RULE(regs_slice_mt_cmd_i.op inside {MT_OP_CLEAN, MT_OP_INVAL});
        `LGN_RULE(regs_slice_mt_cmd_i.scope inside {MT_SCOPE_ADDR, MT_SCOPE_PART, MT_SCOPE_ALL});
      end
      // One counter read at a time, with its selection held until the answer
      if (cnt_busy_q) begin
        `LGN_RULE(!regs_slice_cnt_valid_i);
        `LGN_RULE(regs_slice_cnt_req_i == cnt_req_q);
      end
      if (regs_slice_cnt_valid_i) begin
        `LGN_RULE(regs_slice_cnt_req_i.kind inside {CNT_HIT, CNT_MISS, CNT_OCC});
      end
    end
  end

`undef LGN_RULE

endmodule
