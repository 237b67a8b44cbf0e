// Testbench of the register block's error records, interrupts, refused writes and counters.
module tb_regs
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 512
);
  localparam int unsigned NUM_RECORDS = 1 + 2 * NUM_SLICES;
  localparam int unsigned SEED = 5;
  localparam int unsigned EVENT_WAIT = 16;  // an event reaches its record within this
  localparam int unsigned CNT_WAIT_LIMIT = 64;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic          [APB_ADDR_W-1:0]                  paddr;
  logic          [APB_DATA_W-1:0]                  pwdata;
  logic                                            pready;
  logic          [APB_DATA_W-1:0]                  prdata;
  logic                                            pslverr;
  lgn_part_cfg_t                                   slice_cfg;
  logic                                            end_interval;
  logic          [          15:0]                  scrub_period;
  logic          [NUM_SLICES-1:0]                  mt_valid;
  lgn_mt_cmd_t                                     mt_cmd;
  logic          [NUM_SLICES-1:0]                  mt_done;
  logic          [NUM_SLICES-1:0]                  sweep_done;
  logic          [NUM_SLICES-1:0]                  cnt_valid_out;
  lgn_cnt_req_t                                    cnt_req;
  logic          [NUM_SLICES-1:0]                  cnt_valid_in;
  logic          [NUM_SLICES-1:0][      CNT_W-1:0] cnt_value;
  lgn_err_evt_t  [NUM_SLICES-1:0][NUM_ERR_SRC-1:0] slice_err;
  logic                                            irq_error;
  logic                                            irq_maint;

  lgn_regs #(
      .SETS(SETS)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .apb_regs_psel_i          (psel),
      .apb_regs_penable_i       (penable),
      .apb_regs_pwrite_i        (pwrite),
      .apb_regs_paddr_i         (paddr),
      .apb_regs_pwdata_i        (pwdata),
      .apb_regs_pstrb_i         (4'hF),
      .apb_regs_pprot_i         (3'd0),
      .regs_apb_pready_o        (pready),
      .regs_apb_prdata_o        (prdata),
      .regs_apb_pslverr_o       (pslverr),
      .regs_slice_cfg_o         (slice_cfg),
      .regs_slice_end_interval_o(end_interval),
      .regs_slice_scrub_period_o(scrub_period),
      .regs_slice_mt_valid_o    (mt_valid),
      .regs_slice_mt_cmd_o      (mt_cmd),
      .slice_regs_mt_done_i     (mt_done),
      .slice_regs_sweep_done_i  (sweep_done),
      .regs_slice_cnt_valid_o   (cnt_valid_out),
      .regs_slice_cnt_req_o     (cnt_req),
      .slice_regs_cnt_valid_i   (cnt_valid_in),
      .slice_regs_cnt_value_i   (cnt_value),
      .slice_regs_err_i         (slice_err),
      .regs_irq_error_o         (irq_error),
      .regs_irq_maint_o         (irq_maint)
  );

  // MODEL
  // Records as the specification describes them, updated when the bench sends events.
  typedef struct {
    logic valid;
    logic overflow;
    int unsigned count;
    lgn_err_code_e code;
    logic [ERR_INFO_W-1:0] info;
    int unsigned slice;
  } record_t;

  record_t model[NUM_RECORDS];
  logic [3:0] irq_model;
  int unsigned errors;
  longint unsigned cycle;

  // Counter slices: answer after a delay, or never when silent
  int unsigned cnt_delay[NUM_SLICES];
  logic cnt_silent[NUM_SLICES];
  int unsigned cnt_timer[NUM_SLICES];
  logic cnt_busy[NUM_SLICES];
  lgn_cnt_req_t cnt_req_seen[NUM_SLICES];

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL @%0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return $urandom % limit;
  endfunction

  function automatic int unsigned record_of(input lgn_err_code_e code, input int unsigned slice);
    if (code[4:3] == 2'd0) return 0;
    if (code[4:3] == 2'd1) return 1 + 2 * slice;
    return 2 + 2 * slice;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] record_addr(input int unsigned rec);
    if (rec == 0) return 12'h300;
    return 12'h400 + APB_ADDR_W'(((rec - 1) / 2) * 'h20) + APB_ADDR_W'(((rec - 1) % 2) * 'h10);
  endfunction

  // Events of one cycle, in slice then source order, the request event of the block last
  function automatic void model_events(input lgn_err_evt_t events[NUM_SLICES][NUM_ERR_SRC],
                                       input lgn_err_evt_t block_event);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int src = 0; src < NUM_ERR_SRC; src++) begin
        if (events[slice][src].valid) model_one(events[slice][src], slice);
      end
    end
    if (block_event.valid) model_one(block_event, 0);
  endfunction

  function automatic void model_one(input lgn_err_evt_t event_in, input int unsigned slice);
    int unsigned rec;
    rec = record_of(event_in.code, slice);
    if (!model[rec].valid) begin
      model[rec].valid = 1'b1;
      model[rec].code  = event_in.code;
      model[rec].info  = event_in.info;
      model[rec].slice = slice;
    end
    model[rec].count += 1 + event_in.extra;
    if (model[rec].count > 'hFFFF) model[rec].count = 'hFFFF;
    if (model[rec].count > 1) model[rec].overflow = 1'b1;
    if (rec == 0) irq_model[0] = 1'b1;
    else if (rec % 2 == 1) irq_model[1] = 1'b1;
    else irq_model[2] = 1'b1;
  endfunction

  function automatic void model_clear(input int unsigned rec);
    model[rec].valid = 1'b0;
    model[rec].overflow = 1'b0;
    model[rec].count = 0;
    model[rec].code = ERR_NONE;
    model[rec].info = '0;
    model[rec].slice = 0;
  endfunction

  // APB
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata,
                     output logic error, output int unsigned waits);
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk_i);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      @(negedge clk_i);
      waits++;
      #1;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk_i);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output logic error);
    logic [APB_DATA_W-1:0] unused;
    int unsigned waits;
    apb(1'b1, addr, data, unused, error, waits);
    if (waits > 1) fail($sformatf("write %h took %0d wait states", addr, waits));
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic error;
    int unsigned waits;
    apb(1'b0, addr, '0, data, error, waits);
    if (error) fail($sformatf("read %h: PSLVERR", addr));
    if (waits > 1) fail($sformatf("read %h took %0d wait states", addr, waits));
  endtask

  task automatic check_record(input int unsigned rec, input string what);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] info_lo;
    logic [APB_DATA_W-1:0] info_hi;
    logic [APB_DATA_W-1:0] expected_status;
    logic [APB_DATA_W-1:0] expected_hi;
    read_reg(record_addr(rec), status);
    read_reg(record_addr(rec) + 4, info_lo);
    read_reg(record_addr(rec) + 8, info_hi);
    expected_status = {
      model[rec].valid, model[rec].overflow, 1'b0, model[rec].code, 8'd0, 16'(model[rec].count)
    };
    expected_hi = 32'(model[rec].info[ERR_INFO_W-1:32]);
    if (rec == 0) expected_hi |= 32'(model[rec].slice) << 24;
    if (status != expected_status || info_lo != model[rec].info[31:0] || info_hi != expected_hi)
    begin
      fail($sformatf(
           "%s record %0d: status %h/%h info %h_%h/%h_%h",
           what,
           rec,
           status,
           expected_status,
           info_hi,
           info_lo,
           expected_hi,
           model[rec].info[31:0]
           ));
    end
  endtask

  task automatic check_all(input string what);
    for (int rec = 0; rec < int'(NUM_RECORDS); rec++) check_record(rec, what);
  endtask

  task automatic clear_record(input int unsigned rec);
    logic error;
    write_reg(record_addr(rec), 32'h8000_0000, error);
    if (error) fail("record clear refused");
    model_clear(rec);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // EVENT DRIVER
  // Events are applied from negedge to negedge and added to the model as they are sent.
  lgn_err_code_e codes[$];

  function automatic lgn_err_evt_t random_event();
    lgn_err_evt_t value;
    value.valid = 1'b1;
    value.code  = codes[rand_below(codes.size())];
    value.info  = {$urandom, $urandom};
    value.extra = rand_below(4) == 0 ? ERR_EXTRA_W'(rand_below(1 << ERR_EXTRA_W)) : '0;
    return value;
  endfunction

  task automatic send_events(input int unsigned percent, input int unsigned cycles);
    repeat (cycles) begin
      lgn_err_evt_t events[NUM_SLICES][NUM_ERR_SRC];
      lgn_err_evt_t none;
      none = '0;
      @(negedge clk_i);
      cycle++;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int src = 0; src < NUM_ERR_SRC; src++) begin
          events[slice][src] = rand_below(100) < percent ? random_event() : '0;
          slice_err[slice][src] = events[slice][src];
        end
      end
      model_events(events, none);
    end
    @(negedge clk_i);
    slice_err = '0;
  endtask

  // SLICE COUNTER MODEL
  function automatic logic [CNT_W-1:0] counter_value(input int unsigned slice,
                                                     input lgn_cnt_req_t req);
    return {8'(slice), 8'(req.kind), 8'(req.part), 8'hA5};
  endfunction

  always @(posedge clk_i) begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      cnt_valid_in[slice] <= 1'b0;
      if (cnt_valid_out[slice]) begin
        cnt_busy[slice] <= 1'b1;
        cnt_timer[slice] <= cnt_delay[slice];
        cnt_req_seen[slice] <= cnt_req;
      end else if (cnt_busy[slice]) begin
        if (cnt_timer[slice] == 0) begin
          cnt_busy[slice] <= 1'b0;
          if (!cnt_silent[slice]) begin
            cnt_valid_in[slice] <= 1'b1;
            cnt_value[slice] <= counter_value(slice, cnt_req_seen[slice]);
          end
        end else begin
          cnt_timer[slice] <= cnt_timer[slice] - 1;
        end
      end
    end
  end

  // The specification wants the interrupt levels from flops, so they may only change
  // right after a clock edge.
  // The clock rises at 5 + 10k.
  always @(irq_error or irq_maint) begin
    if (rst_ni && $time % 10 != 5) fail("interrupt level changed away from a rising edge");
  end

  // TESTS
  task automatic test_records();
    // One event: captured, counted once, no overflow
    codes = {ERR_DATA_CE};
    begin
      lgn_err_evt_t events[NUM_SLICES][NUM_ERR_SRC];
      lgn_err_evt_t none;
      none = '0;
      foreach (events[slice, src]) events[slice][src] = '0;
      @(negedge clk_i);
      events[3][ERR_SRC_DA] = random_event();
      slice_err[3][ERR_SRC_DA] = events[3][ERR_SRC_DA];
      model_events(events, none);
      @(negedge clk_i);
      slice_err = '0;
    end
    idle(EVENT_WAIT);
    check_all("first event");

    // Random events from every slice and source, several per cycle
    codes = {
      ERR_REQ_OPCODE,
      ERR_REQ_CROSS,
      ERR_REQ_CREDIT,
      ERR_TAG_CE,
      ERR_DATA_CE,
      ERR_LBUF_CE,
      ERR_TAG_UE,
      ERR_DATA_UE,
      ERR_LBUF_UE,
      ERR_AXI_RRESP,
      ERR_AXI_STRAY_R
    };
    for (int round = 0; round < 20; round++) begin
      send_events(rand_below(30), 1 + rand_below(20));
      idle(EVENT_WAIT);
      check_all($sformatf("random round %0d", round));
      for (int rec = 0; rec < int'(NUM_RECORDS); rec++) begin
        if (rand_below(3) == 0) clear_record(rec);
      end
      idle(EVENT_WAIT);
      check_all($sformatf("after clears %0d", round));
    end

    // Saturation of the request record: every source of every slice each cycle
    codes = {ERR_REQ_OPCODE};
    send_events(100, 1300);
    idle(EVENT_WAIT);
    check_all("saturation");
    for (int rec = 0; rec < int'(NUM_RECORDS); rec++) clear_record(rec);
    idle(EVENT_WAIT);
    check_all("cleared after saturation");
  endtask

  // An event near a clear leaves the record either cleared or holding that one event. An
  // event sampled at or after the clearing edge is always kept, and one sampled 16 or more
  // cycles before it is always cleared.
  task automatic test_clear_race();
    codes = {ERR_TAG_UE};
    for (int event_at = 0; event_at <= 30; event_at++) begin
      lgn_err_evt_t sent;
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] info_lo;
      logic error;
      int unsigned rec;
      int delta;
      rec   = 2 + 2 * 5;
      sent  = random_event();
      // The write starts at negedge 21, its access phase is at negedge 22, and the clear
      // takes effect at the rising edge after that.
      delta = event_at - 22;
      fork
        begin
          repeat (20) @(negedge clk_i);
          write_reg(record_addr(rec), 32'h8000_0000, error);
        end
        begin
          repeat (event_at) @(negedge clk_i);
          slice_err[5][ERR_SRC_TP] = sent;
          @(negedge clk_i);
          slice_err = '0;
        end
      join
      irq_model[2] = 1'b1;
      idle(EVENT_WAIT + 4);
      read_reg(record_addr(rec), status);
      read_reg(record_addr(rec) + 4, info_lo);
      if (status == '0) begin
        if (delta >= 0) fail($sformatf("event %0d cycles after the clear was lost", delta));
      end else if (status != {1'b1, sent.extra != '0, 1'b0, ERR_TAG_UE, 8'd0, 16'(1 + sent.extra)} ||
                   info_lo != sent.info[31:0]) begin
        fail($sformatf("event %0d cycles from the clear: status %h", delta, status));
      end else if (delta <= -16) begin
        fail($sformatf("event %0d cycles before the clear survived it", -delta));
      end
      clear_record(rec);
      idle(EVENT_WAIT);
    end
  endtask

  // Events from one source every cycle, each with its index as info, and a clear in the
  // middle. The cleared record must hold exactly the events from one index on, with that
  // index captured, so the event that meets the clear is neither lost nor counted twice.
  task automatic test_clear_stream();
    localparam int unsigned STREAM = 48;
    codes = {ERR_DATA_CE};
    for (int round = 0; round < 12; round++) begin
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] info_lo;
      logic error;
      int unsigned rec;
      int unsigned slice;
      int unsigned first;
      slice = rand_below(NUM_SLICES);
      rec   = 1 + 2 * slice;
      fork
        begin
          repeat (10 + round) @(negedge clk_i);
          write_reg(record_addr(rec), 32'h8000_0000, error);
        end
        begin
          for (int index = 0; index < int'(STREAM); index++) begin
            lgn_err_evt_t sent;
            @(negedge clk_i);
            sent = '0;
            sent.valid = 1'b1;
            sent.code = ERR_DATA_CE;
            sent.info = ERR_INFO_W'(index + 1);
            slice_err[slice][ERR_SRC_DA] = sent;
          end
          @(negedge clk_i);
          slice_err = '0;
        end
      join
      irq_model[1] = 1'b1;
      idle(EVENT_WAIT);
      read_reg(record_addr(rec), status);
      read_reg(record_addr(rec) + 4, info_lo);
      first = info_lo;
      if (first == 0 || first > STREAM || status[15:0] != 16'(STREAM + 1 - first) ||
          status[31:24] != {1'b1, STREAM + 1 - first > 1, 1'b0, ERR_DATA_CE}) begin
        fail($sformatf("clear in a stream: status %h, first event %0d", status, first));
      end else if (first < 10 + round || first > 10 + round + EVENT_WAIT) begin
        fail($sformatf("clear at event %0d kept events from %0d on", 10 + round, first));
      end
      clear_record(rec);
      idle(EVENT_WAIT);
    end
  endtask

  task automatic test_interrupts();
    logic [APB_DATA_W-1:0] value;
    logic error;
    read_reg(REG_IRQ_STATUS, value);
    if (value[2:0] != irq_model[2:0]) fail($sformatf("IRQ_STATUS %h/%h", value, irq_model));
    if (irq_error) fail("error interrupt high with every enable low");
    write_reg(REG_IRQ_ENABLE, 32'h2, error);
    idle(3);
    if (irq_error != irq_model[1]) fail("error interrupt does not follow the CE enable");
    write_reg(REG_IRQ_STATUS, 32'h7, error);
    irq_model[2:0] = '0;
    idle(3);
    if (irq_error) fail("error interrupt high after W1C");
    read_reg(REG_IRQ_STATUS, value);
    if (value[2:0] != 3'd0) fail($sformatf("IRQ_STATUS %h after W1C", value));

    // A UE event raises only its own status bit
    codes = {ERR_AXI_BRESP};
    send_events(5, 3);
    idle(EVENT_WAIT);
    read_reg(REG_IRQ_STATUS, value);
    if (value[2:0] != irq_model[2:0]) fail($sformatf("IRQ_STATUS %h/%h", value, irq_model));
    if (irq_error) fail("error interrupt high with the UE enable low");
    write_reg(REG_IRQ_ENABLE, 32'h4, error);
    idle(3);
    if (irq_error != irq_model[2]) fail("error interrupt does not follow the UE enable");

    // An event in the same cycle as the W1C leaves the bit set. The event is kept on for
    // the whole access, so one of its cycles meets the write.
    write_reg(REG_IRQ_STATUS, 32'h7, error);
    irq_model[2:0] = '0;
    fork
      write_reg(REG_IRQ_STATUS, 32'h4, error);
      send_events(100, 6);
    join
    idle(EVENT_WAIT);
    read_reg(REG_IRQ_STATUS, value);
    if (!value[2]) fail("UE status cleared by a W1C that met events");
    check_all("interrupt events");
  endtask

  task automatic test_refused();
    logic [APB_DATA_W-1:0] value;
    logic error;
    lgn_err_evt_t refused;
    refused = '0;
    refused.valid = 1'b1;
    refused.code = ERR_REG_REFUSED;

    // Accepted values first
    write_reg(REG_PART_BASE + 12'h30, 32'h0000_00F0, error);
    if (error) fail("way mask write refused");
    write_reg(REG_PART_BASE + 12'h34, 32'h0000_0100, error);
    if (error) fail("quota write refused");

    // Empty way mask
    write_reg(REG_PART_BASE + 12'h30, 32'hFFFF_0000, error);
    if (!error) fail("empty way mask accepted");
    refused.info = ERR_INFO_W'({32'hFFFF_0000, 12'h130});
    model_one(refused, 0);
    read_reg(REG_PART_BASE + 12'h30, value);
    if (value != 32'h0000_00F0) fail($sformatf("way mask %h after a refused write", value));

    // Negative quota
    write_reg(REG_PART_BASE + 12'h34, 32'h8000_0001, error);
    if (!error) fail("negative quota accepted");
    refused.info = ERR_INFO_W'({32'h8000_0001, 12'h134});
    model_one(refused, 0);
    read_reg(REG_PART_BASE + 12'h34, value);
    if (value != 32'h0000_0100) fail($sformatf("quota %h after a refused write", value));

    // Interval length out of range, the aging bit is not taken either
    read_reg(REG_CTRL, value);
    write_reg(REG_CTRL, 32'h0000_1901, error);
    if (!error) fail("interval 25 accepted");
    refused.info = ERR_INFO_W'({32'h0000_1901, 12'h010});
    model_one(refused, 0);
    write_reg(REG_CTRL, 32'h0000_0301, error);
    if (!error) fail("interval 3 accepted");
    refused.info = ERR_INFO_W'({32'h0000_0301, 12'h010});
    model_one(refused, 0);
    read_reg(REG_CTRL, value);
    if (value != 32'h0000_0C00) fail($sformatf("CTRL %h after refused writes", value));

    // Counter kind 3
    write_reg(REG_CNT_SEL, 32'h0003_0000, error);
    if (!error) fail("counter kind 3 accepted");
    refused.info = ERR_INFO_W'({32'h0003_0000, 12'h800});
    model_one(refused, 0);
    idle(EVENT_WAIT);
    check_all("refused writes");
  endtask

  task automatic test_counters();
    logic [APB_DATA_W-1:0] value;
    logic error;
    int unsigned waits;
    for (int round = 0; round < 40; round++) begin
      lgn_cnt_req_t req;
      int unsigned  slice;
      slice = rand_below(NUM_SLICES);
      req.kind = lgn_cnt_kind_e'(rand_below(3));
      req.part = PART_W'(rand_below(NUM_PARTS));
      cnt_delay[slice] = rand_below(40);
      cnt_silent[slice] = round % 8 == 7;
      write_reg(REG_CNT_SEL, {14'd0, req.kind, 4'd0, req.part, 5'd0, 3'(slice)}, error);
      if (error) fail("CNT_SEL write refused");
      read_reg(REG_CNT_SEL, value);
      if (value != {14'd0, req.kind, 4'd0, req.part, 5'd0, 3'(slice)}) fail("CNT_SEL read back");
      apb(1'b0, REG_CNT_DATA, '0, value, error, waits);
      if (waits + 1 > CNT_WAIT_LIMIT) fail($sformatf("CNT_DATA took %0d cycles", waits + 1));
      if (cnt_silent[slice]) begin
        if (!error || value != '0) fail("CNT_DATA without an answer did not end in PSLVERR and 0");
      end else if (error || value != counter_value(slice, req)) begin
        fail($sformatf("CNT_DATA %h/%h error %0b", value, counter_value(slice, req), error));
      end
      idle(45);  // a silent slice finishes its own timer before the next read
    end
    idle(EVENT_WAIT);
    check_all("counters");
  endtask

  // The runner names the test with +TEST
  function automatic string test_name();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_regs";
    return name;
  endfunction

  initial begin
    int unsigned seed;
    string name;
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    name = test_name();
    errors = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    mt_done = '0;
    sweep_done = '1;
    slice_err = '0;
    irq_model = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      cnt_delay[slice]  = 3;
      cnt_silent[slice] = 1'b0;
      cnt_busy[slice]   = 1'b0;
    end
    for (int rec = 0; rec < int'(NUM_RECORDS); rec++) model_clear(rec);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk_i);

    if (name == "regs_records" || name == "tb_regs") test_records();
    if (name == "regs_clear_race" || name == "tb_regs") test_clear_race();
    if (name == "regs_clear_stream" || name == "tb_regs") test_clear_stream();
    if (name == "regs_interrupts" || name == "tb_regs") begin
      // Events of every kind before the interrupt checks
      codes = {ERR_REQ_PART, ERR_TAG_CE};
      send_events(10, 4);
      idle(EVENT_WAIT);
      test_interrupts();
    end
    if (name == "regs_refused" || name == "tb_regs") test_refused();
    if (name == "regs_counters" || name == "tb_regs") test_counters();

    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  end

endmodule
