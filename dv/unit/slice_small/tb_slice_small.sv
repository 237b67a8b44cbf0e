// Testbench of one small slice with its checkers, a port driver and a memory model.
module tb_slice_small
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned TRACKERS = 9
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned WORDS = DATA_W / 32;
  localparam int unsigned MEMORY_LATENCY = 20;  // cycles from AR to R and from the last W to B
  // Longer than the 30,000 counted cycles of the maintenance checker's walk progress
  // limit, so that a checker that counted the wait on the memory as a stall would fire.
  localparam int unsigned SLOW_HOLD = 32_000;
  localparam longint unsigned CYCLE_BUDGET = 50_000;
  localparam int unsigned OCCUPANCY_POLL = 16;  // cycles between occupancy reads

  logic clk = 1'b0;
  logic reset_n = 1'b1;
  logic rst_n;

  always #5 clk = !clk;

  lgn_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(reset_n),
      .rst_no(rst_n)
  );

  // DUT PORTS
  logic                                              request_valid;
  logic                                              request_ready;
  lgn_slice_req_t                                    request;
  logic           [  NUM_PORTS-1:0]                  response_valid;
  lgn_rsp_t       [  NUM_PORTS-1:0]                  response;
  logic           [  NUM_PORTS-1:0]                  response_pop;
  logic           [  NUM_PORTS-1:0]                  refusal_valid;
  lgn_rej_t       [  NUM_PORTS-1:0]                  refusal;
  logic           [  NUM_PORTS-1:0]                  refusal_pop;
  logic           [  NUM_PORTS-1:0]                  refusal_room;
  logic           [  NUM_PORTS-1:0][NUM_CLASSES-1:0] grant;
  logic                                              ar_valid;
  logic                                              ar_ready;
  lgn_axi_ax_t                                       ar;
  logic                                              aw_valid;
  logic                                              aw_ready;
  lgn_axi_ax_t                                       aw;
  logic                                              w_valid;
  logic                                              w_ready;
  lgn_axi_w_t                                        w;
  logic                                              r_valid;
  logic                                              r_ready;
  lgn_axi_r_t                                        r;
  logic                                              b_valid;
  logic                                              b_ready;
  lgn_axi_b_t                                        b;
  lgn_part_cfg_t                                     partition_config;
  logic                                              end_interval;
  logic                                              command_valid;
  lgn_mt_cmd_t                                       command;
  logic                                              command_done;
  logic                                              sweep_done;
  logic                                              counter_request_valid;
  lgn_cnt_req_t                                      counter_request;
  logic                                              counter_valid;
  logic           [      CNT_W-1:0]                  counter_value;
  lgn_err_evt_t   [NUM_ERR_SRC-1:0]                  error_events;

  lgn_slice #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_slice (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .dist_slice_req_valid_i   (request_valid),
      .slice_dist_req_ready_o   (request_ready),
      .dist_slice_req_i         (request),
      .slice_dist_rsp_valid_o   (response_valid),
      .slice_dist_rsp_o         (response),
      .dist_slice_rsp_pop_i     (response_pop),
      .slice_dist_rej_valid_o   (refusal_valid),
      .slice_dist_rej_o         (refusal),
      .dist_slice_rej_pop_i     (refusal_pop),
      .slice_dist_rej_room_o    (refusal_room),
      .slice_dist_grant_o       (grant),
      .dist_slice_claim_i       ('0),
      .slice_mem_ar_valid_o     (ar_valid),
      .mem_slice_ar_ready_i     (ar_ready),
      .slice_mem_ar_o           (ar),
      .slice_mem_aw_valid_o     (aw_valid),
      .mem_slice_aw_ready_i     (aw_ready),
      .slice_mem_aw_o           (aw),
      .slice_mem_w_valid_o      (w_valid),
      .mem_slice_w_ready_i      (w_ready),
      .slice_mem_w_o            (w),
      .mem_slice_r_valid_i      (r_valid),
      .slice_mem_r_ready_o      (r_ready),
      .mem_slice_r_i            (r),
      .mem_slice_b_valid_i      (b_valid),
      .slice_mem_b_ready_o      (b_ready),
      .mem_slice_b_i            (b),
      .regs_slice_cfg_i         (partition_config),
      .regs_slice_end_interval_i(end_interval),
      .regs_slice_scrub_period_i(16'd0),
      .regs_slice_mt_valid_i    (command_valid),
      .regs_slice_mt_cmd_i      (command),
      .slice_regs_mt_done_o     (command_done),
      .slice_regs_sweep_done_o  (sweep_done),
      .regs_slice_cnt_valid_i   (counter_request_valid),
      .regs_slice_cnt_req_i     (counter_request),
      .slice_regs_cnt_valid_o   (counter_valid),
      .slice_regs_cnt_value_o   (counter_value),
      .slice_regs_err_o         (error_events)
  );

  // RUN STATE
  string test_name;
  string step;  // printed when the cycle budget runs out
  longint unsigned cycle = 0;
  longint unsigned budget;
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 25) $display("FAIL @%0d: %s", cycle, message);
  endfunction

  function automatic void finish_test();
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(input int unsigned tag,
                                                       input int unsigned set);
    return (LINE_ADDR_W'(tag) << SET_BITS) | LINE_ADDR_W'(set);
  endfunction

  function automatic logic [ADDR_W-1:0] address_of(input logic [LINE_ADDR_W-1:0] line,
                                                   input int unsigned beat);
    return {line, OFFSET_W'(0)} + ADDR_W'(beat * BEAT_BYTES);
  endfunction

  // MEMORY MODEL
  // Unwritten memory holds a pattern of its address. Reads and writes are served in order
  // of their handshakes, and the latency of each is taken when it is accepted.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   address;
    longint unsigned     due;
  } pending_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strobe;
    logic              last;
  } write_beat_t;

  logic [DATA_W-1:0] memory[logic [ADDR_W-1:0]];  // by beat address

  pending_t read_queue[$];
  pending_t write_queue[$];
  pending_t b_queue[$];
  write_beat_t w_queue[$];
  int unsigned read_latency = MEMORY_LATENCY;
  int unsigned write_latency = MEMORY_LATENCY;
  int unsigned r_beat = 0;
  int unsigned reads_taken = 0;
  int unsigned writes_taken = 0;
  int unsigned writes_done = 0;
  logic [ADDR_W-1:0] last_read_address;
  logic [ADDR_W-1:0] last_write_address;
  longint unsigned last_r_cycle = 0;
  longint unsigned last_b_cycle = 0;

  function automatic logic [DATA_W-1:0] pattern_of(input logic [ADDR_W-1:0] address);
    return {WORDS{address[31:0] ^ 32'h5A5A_0000}};
  endfunction

  function automatic logic [DATA_W-1:0] memory_beat(input logic [ADDR_W-1:0] address);
    return memory.exists(address) ? memory[address] : pattern_of(address);
  endfunction

  assign ar_ready = 1'b1;
  assign aw_ready = 1'b1;
  assign w_ready  = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      // Requests
      if (ar_valid) begin
        if (ar.len != AXI_LEN_LINE || ar.addr[OFFSET_W-1:0] != '0) begin
          fail($sformatf("AR of address %h with length %0d", ar.addr, ar.len));
        end
        read_queue.push_back('{ar.id, ar.addr, cycle + read_latency});
        last_read_address = ar.addr;
        reads_taken++;
      end
      if (aw_valid) begin
        if (aw.len != AXI_LEN_LINE || aw.addr[OFFSET_W-1:0] != '0) begin
          fail($sformatf("AW of address %h with length %0d", aw.addr, aw.len));
        end
        write_queue.push_back('{aw.id, aw.addr, 0});
        last_write_address = aw.addr;
        writes_taken++;
      end
      if (w_valid) begin
        if (w.user) fail("W beat poisoned");
        w_queue.push_back('{w.data, w.strb, w.last});
      end

      // Writes with both beats
      while (write_queue.size() != 0 && w_queue.size() >= 2) begin
        pending_t write_request;
        write_request = write_queue.pop_front();
        for (int unsigned beat = 0; beat < 2; beat++) begin
          write_beat_t data_beat;
          logic [DATA_W-1:0] merged;
          data_beat = w_queue.pop_front();
          if (data_beat.last != (beat == 1)) fail($sformatf("W last flag on beat %0d", beat));
          merged = memory_beat(address_of(write_request.address[ADDR_W-1:OFFSET_W], beat));
          for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
            if (data_beat.strobe[byte_index]) begin
              merged[byte_index*8+:8] = data_beat.data[byte_index*8+:8];
            end
          end
          memory[address_of(write_request.address[ADDR_W-1:OFFSET_W], beat)] = merged;
        end
        write_request.due = cycle + write_latency;
        b_queue.push_back(write_request);
      end

      // R
      if (r_valid && r_ready) begin
        if (r_beat == 1) begin
          void'(read_queue.pop_front());
          last_r_cycle = cycle;
        end
        r_beat = 1 - r_beat;
      end
      if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
        r_valid <= 1'b1;
        r.id    <= read_queue[0].id;
        r.data  <= memory_beat(read_queue[0].address + ADDR_W'(r_beat * BEAT_BYTES));
        r.resp  <= AXI_RESP_OKAY;
        r.last  <= r_beat == 1;
        r.user  <= 1'b0;
      end else begin
        r_valid <= 1'b0;
      end

      // B
      if (b_valid && b_ready) begin
        void'(b_queue.pop_front());
        last_b_cycle = cycle;
        writes_done++;
      end
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        b_valid <= 1'b1;
        b.id    <= b_queue[0].id;
        b.resp  <= AXI_RESP_OKAY;
      end else begin
        b_valid <= 1'b0;
      end
    end
  end

  // DISTRIBUTOR LANES
  // Every port takes one lane a cycle, as the distributor does: a refusal between data
  // responses and ahead of a waiting one, except that after REJ_RUN refusals in a row the
  // data response goes first.
  localparam int unsigned REJ_RUN = 4;

  logic [NUM_PORTS-1:0]      response_lock;
  logic [NUM_PORTS-1:0][2:0] refusal_run;
  logic                      hold_refusals = 1'b0;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      refusal_pop[port] = refusal_valid[port] && !hold_refusals && !response_lock[port] &&
          !(response_valid[port] && refusal_run[port] == 3'(REJ_RUN));
      response_pop[port] = response_valid[port] && !refusal_pop[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_lock <= '0;
      refusal_run   <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (response_pop[port]) begin
          response_lock[port] <= !response[port].last;
          refusal_run[port]   <= '0;
        end else if (refusal_pop[port] && refusal_run[port] != 3'(REJ_RUN)) begin
          refusal_run[port] <= refusal_run[port] + 3'd1;
        end
      end
    end
  end

  // RESPONSES AND EVENTS
  // A refusal is the whole answer of its request, so it is kept as a beat with last set
  lgn_rsp_t        response_queue [$];
  int unsigned     done_count = 0;
  longint unsigned done_cycle = 0;
  logic            swept = 1'b0;
  lgn_err_code_e   ingress_errors [$];  // expected events of the ingress, in order

  function automatic lgn_rsp_t answer_of_refusal(input lgn_rej_t entry);
    lgn_rsp_t answer;
    answer       = '0;
    answer.rtype = entry.rtype;
    answer.rid   = entry.rid;
    answer.cls   = entry.cls;
    answer.last  = 1'b1;
    return answer;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (response_pop[0]) response_queue.push_back(response[0]);
      if (refusal_pop[0]) response_queue.push_back(answer_of_refusal(refusal[0]));
      if ((response_valid[NUM_PORTS-1:1] | refusal_valid[NUM_PORTS-1:1]) != '0) begin
        fail("response on a port without requests");
      end
      if (command_done) begin
        done_count++;
        done_cycle = cycle;
      end
      if (sweep_done) swept = 1'b1;
      for (int source = 0; source < NUM_ERR_SRC; source++) begin
        if (error_events[source].valid && source == ERR_SRC_ING &&
            ingress_errors.size() != 0 && error_events[source].code == ingress_errors[0]) begin
          void'(ingress_errors.pop_front());
        end else if (error_events[source].valid) begin
          fail($sformatf(
               "error event %s at %h from source %0d",
               error_events[source].code.name(),
               error_events[source].info,
               source
               ));
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == budget) begin
      fail($sformatf("cycle budget of %0d cycles ran out in step '%s'", budget, step));
      $display("DUMP reads %0d writes %0d B given %0d, commands done %0d", reads_taken,
               writes_taken, writes_done, done_count);
      finish_test();
    end
  end

  // PORT DRIVER
  // A header is presented only after a cycle in which its port had refusal room, as the
  // distributor grants it in that cycle and loads it into its slice register.
  logic request_taken;
  logic [NUM_PORTS-1:0] room_before;

  always @(posedge clk) begin
    request_taken <= request_valid && request_ready;
    room_before   <= refusal_room;
  end

  task automatic send_beat(input lgn_req_t beat, input bit header);
    request = '0;
    request.req = beat;
    if (header) begin
      request.decode = decode_of_header(beat.addr[OFFSET_W-1:0], beat.len, beat.opcode, beat.part);
      while (!room_before[request.port]) @(negedge clk);
    end
    request_valid = 1'b1;
    do @(negedge clk); while (!request_taken);
    request_valid = 1'b0;
  endtask

  task automatic send_write(input logic [LINE_ADDR_W-1:0] line, input int unsigned part,
                            input int unsigned rid, input logic [1:0][DATA_W-1:0] data);
    lgn_req_t beat;
    beat        = '0;
    beat.addr   = address_of(line, 0);
    beat.len    = LEN_W'(63);
    beat.opcode = OPC_WRITE;
    beat.part   = PART_ID_W'(part);
    beat.rid    = RID_W'(rid);
    beat.strb   = '1;
    beat.data   = data[0];
    send_beat(beat, 1'b1);
    beat.data = data[1];
    beat.last = 1'b1;
    send_beat(beat, 1'b0);
  endtask

  task automatic send_read(input logic [LINE_ADDR_W-1:0] line, input int unsigned part,
                           input int unsigned rid);
    lgn_req_t beat;
    beat        = '0;
    beat.addr   = address_of(line, 0);
    beat.len    = LEN_W'(63);
    beat.opcode = OPC_READ;
    beat.part   = PART_ID_W'(part);
    beat.rid    = RID_W'(rid);
    beat.last   = 1'b1;
    send_beat(beat, 1'b1);
  endtask

  task automatic expect_ack(input int unsigned rid);
    lgn_rsp_t answer;
    while (response_queue.size() == 0) @(negedge clk);
    answer = response_queue.pop_front();
    if (answer.rtype != RSP_ACK || answer.rid != RID_W'(rid) || !answer.last) begin
      fail($sformatf(
           "expected ACK of rid %0d, got %s of rid %0d last %b",
           rid,
           answer.rtype.name(),
           answer.rid,
           answer.last
           ));
    end
  endtask

  task automatic expect_data(input int unsigned rid, input logic [1:0][DATA_W-1:0] data);
    lgn_rsp_t answer;
    for (int unsigned beat = 0; beat < 2; beat++) begin
      while (response_queue.size() == 0) @(negedge clk);
      answer = response_queue.pop_front();
      if (answer.rtype != RSP_DATA || answer.rid != RID_W'(rid) || answer.last != (beat == 1) ||
          answer.poison) begin
        fail($sformatf(
             "expected DATA beat %0d of rid %0d, got %s of rid %0d last %b poison %b",
             beat,
             rid,
             answer.rtype.name(),
             answer.rid,
             answer.last,
             answer.poison
             ));
      end else if (answer.data != data[beat]) begin
        fail($sformatf(
             "DATA beat %0d of rid %0d is %h, expected %h", beat, rid, answer.data, data[beat]));
      end
    end
  endtask

  task automatic expect_refusal(input int unsigned rid, input lgn_rsp_type_e rtype);
    lgn_rsp_t answer;
    while (response_queue.size() == 0) @(negedge clk);
    answer = response_queue.pop_front();
    if (answer.rtype != rtype || answer.rid != RID_W'(rid) || !answer.last) begin
      fail($sformatf(
           "expected %s of rid %0d, got %s of rid %0d last %b",
           rtype.name(),
           rid,
           answer.rtype.name(),
           answer.rid,
           answer.last
           ));
    end
  endtask

  // The DATA beats of the read must stay together, with the ERROR before or after them
  task automatic expect_error_and_data(input int unsigned error_rid, input int unsigned data_rid,
                                       input logic [1:0][DATA_W-1:0] data);
    while (response_queue.size() == 0) @(negedge clk);
    if (response_queue[0].rtype == RSP_ERROR) begin
      expect_refusal(error_rid, RSP_ERROR);
      expect_data(data_rid, data);
    end else begin
      expect_data(data_rid, data);
      expect_refusal(error_rid, RSP_ERROR);
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_command(input lgn_mt_op_e op);
    @(negedge clk);
    command       = '0;
    command.op    = op;
    command.scope = MT_SCOPE_ALL;
    command_valid = 1'b1;
    @(negedge clk);
    command_valid = 1'b0;
  endtask

  task automatic pulse_end_interval();
    @(negedge clk);
    end_interval = 1'b1;
    @(negedge clk);
    end_interval = 1'b0;
  endtask

  task automatic read_occupancy(input int unsigned part, output int unsigned occupancy);
    @(negedge clk);
    counter_request_valid = 1'b1;
    counter_request.kind  = CNT_OCC;
    counter_request.part  = PART_W'(part);
    @(negedge clk);
    counter_request_valid = 1'b0;
    while (!counter_valid) @(negedge clk);
    occupancy = int'(counter_value);
  endtask

  task automatic check_memory(input logic [LINE_ADDR_W-1:0] line,
                              input logic [1:0][DATA_W-1:0] data);
    for (int unsigned beat = 0; beat < 2; beat++) begin
      if (memory_beat(address_of(line, beat)) != data[beat]) begin
        fail($sformatf(
             "memory beat %0d of line %h is %h, expected %h",
             beat,
             line,
             memory_beat(
                 address_of(line, beat)
             ),
             data[beat]
             ));
      end
    end
  endtask

  // TESTS
  // A dirty line of partition 3 is cleaned while the memory holds its B. At 9 trackers
  // the write-back holds the only tracker left to maintenance, so the walk waits on the
  // memory. Partition 3 goes over a quota of 0 during the clean, and its drain must
  // follow the clean.
  task automatic clean_slow_b();
    logic            [LINE_ADDR_W-1:0]             line;
    logic            [            1:0][DATA_W-1:0] data;
    longint unsigned                               command_cycle;
    int unsigned                                   occupancy;
    int unsigned                                   reads_before;

    line = make_line(5, 1);
    data = {{WORDS{32'hC0DE_0001}}, {WORDS{32'hC0DE_0000}}};

    step = "dirty line";
    send_write(line, 3, 7, data);
    expect_ack(7);
    read_occupancy(3, occupancy);
    if (occupancy != 1)
      fail($sformatf("occupancy of partition 3 is %0d before the clean", occupancy));

    step = "clean";
    write_latency = SLOW_HOLD;
    send_command(MT_OP_CLEAN);
    command_cycle = cycle;
    wait_cycles(30);
    partition_config.quota[3] = '0;
    wait_cycles(2);
    pulse_end_interval();
    while (done_count == 0) @(negedge clk);
    write_latency = MEMORY_LATENCY;
    if (writes_done != 1 || last_write_address != address_of(line, 0)) begin
      fail($sformatf(
           "%0d writes ended by the clean's done, the last to %h", writes_done, last_write_address
           ));
    end
    if (last_b_cycle >= done_cycle) begin
      fail($sformatf("clean done at cycle %0d, before its B at cycle %0d", done_cycle, last_b_cycle
           ));
    end
    if (done_cycle - command_cycle < SLOW_HOLD) begin
      fail($sformatf("clean took %0d cycles, less than the B hold", done_cycle - command_cycle));
    end
    check_memory(line, data);

    step = "drain";
    do begin
      wait_cycles(OCCUPANCY_POLL);
      read_occupancy(3, occupancy);
    end while (occupancy != 0);
    if (writes_taken != 1) fail($sformatf("%0d memory writes, expected one", writes_taken));

    step = "read after the drain";
    reads_before = reads_taken;
    send_read(line, 0, 9);
    expect_data(9, data);
    if (reads_taken != reads_before + 1 || last_read_address != address_of(line, 0)) begin
      fail("the read after the drain did not miss");
    end
    $display("clean from cycle %0d to %0d, B at cycle %0d, drained by cycle %0d", command_cycle,
             done_cycle, last_b_cycle, cycle);
  endtask

  // A read miss waits for its R while a clean walks every line. The walk must come back
  // to the way that the miss holds once its fill has been installed.
  task automatic clean_slow_r();
    logic            [LINE_ADDR_W-1:0]             line;
    logic            [            1:0][DATA_W-1:0] data;
    longint unsigned                               command_cycle;
    int unsigned                                   reads_before;

    line = make_line(9, 2);
    data = {pattern_of(address_of(line, 1)), pattern_of(address_of(line, 0))};

    step = "read miss";
    read_latency = SLOW_HOLD;
    send_read(line, 0, 3);
    while (reads_taken == 0) @(negedge clk);
    read_latency = MEMORY_LATENCY;
    wait_cycles(10);

    step = "clean";
    send_command(MT_OP_CLEAN);
    command_cycle = cycle;
    while (done_count == 0) @(negedge clk);
    if (last_r_cycle == 0 || last_r_cycle >= done_cycle) begin
      fail($sformatf("clean done at cycle %0d, before the R of the miss", done_cycle));
    end
    expect_data(3, data);
    if (writes_taken != 0) fail($sformatf("%0d memory writes of clean lines", writes_taken));

    step = "read hit";
    reads_before = reads_taken;
    send_read(line, 0, 4);
    expect_data(4, data);
    if (reads_taken != reads_before) fail("the read after the fill missed");
    $display("clean from cycle %0d to %0d, R at cycle %0d", command_cycle, done_cycle,
             last_r_cycle);
  endtask

  // A request of an illegal partition is refused with ERROR, alone, while a read miss
  // waits on the memory, and beside a read hit. The ERROR of the miss's neighbour must
  // not wait for the miss's DATA.
  task automatic refused_requests();
    logic [LINE_ADDR_W-1:0]             line;
    logic [            1:0][DATA_W-1:0] data;

    line = make_line(6, 3);
    data = {pattern_of(address_of(line, 1)), pattern_of(address_of(line, 0))};

    step = "error alone";
    ingress_errors.push_back(ERR_REQ_PART);
    send_read(line, NUM_PARTS, 2);
    expect_refusal(2, RSP_ERROR);

    step = "error beside a miss";
    ingress_errors.push_back(ERR_REQ_PART);
    send_read(line, 0, 3);
    send_read(line, NUM_PARTS, 4);
    expect_refusal(4, RSP_ERROR);
    expect_data(3, data);
    if (reads_taken != 1) fail($sformatf("%0d memory reads, expected one", reads_taken));

    step = "error beside a hit";
    ingress_errors.push_back(ERR_REQ_PART);
    send_read(line, 0, 5);
    send_read(line, NUM_PARTS, 6);
    expect_error_and_data(6, 5, data);
    if (reads_taken != 1) fail("the read after the fill missed");

    wait_cycles(10);
    if (ingress_errors.size() != 0) begin
      fail($sformatf("%0d ingress error events missing", ingress_errors.size()));
    end
  endtask

  // Refusals of port 0 are not taken while it sends illegal requests. The first two are
  // refused, and the third header must wait for refusal room until one is taken.
  task automatic refusals_held();
    logic [LINE_ADDR_W-1:0] line;
    logic                   third_sent;
    longint unsigned        release_cycle;
    longint unsigned        sent_cycle;

    line = make_line(2, 1);

    step = "two refusals held";
    hold_refusals = 1'b1;
    for (int unsigned rid = 1; rid <= 3; rid++) ingress_errors.push_back(ERR_REQ_PART);
    send_read(line, NUM_PARTS, 1);
    send_read(line, NUM_PARTS, 2);
    wait_cycles(4);
    if (refusal_room[0]) fail("refusal room with two refusals queued");

    step = "third request";
    third_sent = 1'b0;
    fork
      begin
        send_read(line, NUM_PARTS, 3);
        third_sent = 1'b1;
        sent_cycle = cycle;
      end
      begin
        wait_cycles(12);
        if (third_sent) fail("third request taken without refusal room");
        release_cycle = cycle;
        hold_refusals = 1'b0;
      end
    join
    if (sent_cycle <= release_cycle) begin
      fail($sformatf("third request taken at cycle %0d, refusals released at cycle %0d",
                     sent_cycle, release_cycle));
    end

    step = "answers";
    for (int unsigned rid = 1; rid <= 3; rid++) expect_refusal(rid, RSP_ERROR);
    wait_cycles(10);
    if (ingress_errors.size() != 0) begin
      fail($sformatf("%0d ingress error events missing", ingress_errors.size()));
    end
    $display("refusals released at cycle %0d, third request taken by cycle %0d", release_cycle,
             sent_cycle);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "slice_small_clean_slow_b";
    if (!$value$plusargs("CYCLES=%d", budget)) budget = CYCLE_BUDGET;
    step                           = "reset";
    request_valid                  = 1'b0;
    request                        = '0;
    partition_config               = '0;
    partition_config.interval_log2 = INTERVAL_LOG2_W'(INTERVAL_LOG2_RESET);
    partition_config.way_mask      = '1;
    partition_config.quota         = '1;
    end_interval                   = 1'b0;
    command_valid                  = 1'b0;
    command                        = '0;
    counter_request_valid          = 1'b0;
    counter_request                = '0;

    // Reset is asserted after time 0, so that the flops see its falling edge
    #1 reset_n = 1'b0;
    wait_cycles(10);
    reset_n = 1'b1;
    while (!swept) @(negedge clk);
    pulse_end_interval();
    wait_cycles(4);

    case (test_name)
      "slice_small_clean_slow_b": clean_slow_b();
      "slice_small_clean_slow_r": clean_slow_r();
      "slice_small_refusal": refused_requests();
      "slice_small_refusal_room": refusals_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(20);
    if (response_queue.size() != 0)
      fail($sformatf("%0d response beats left over", response_queue.size()));
    finish_test();
  end

endmodule
