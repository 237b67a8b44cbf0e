// Bit flips in every protected array beside random traffic
class lgn_test_ecc_load extends lgn_test_ecc;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // An event that a record must count once, and the cycles between which it can reach it
  typedef struct {
    longint earliest;
    longint latest;
    int unsigned which;  // 1 correctable, 2 uncorrectable
    int unsigned slice;
    int unsigned code;
    longint info;
    bit optional;  // a flip that a row write may overwrite before any read finds it
  } expected_event_t;

  // A line in way 0 of a set of its own, read over and over with flips between the reads
  typedef struct {
    int unsigned slice;
    int unsigned set;
    line_addr_t line;
    bit uncorrectable;
    int unsigned beat;  // of the uncorrectable word
    int unsigned word;
  } event_line_t;

  localparam int unsigned EVENT_SET_BASE = 100;
  localparam int unsigned EVENT_LINES = 8;  // per slice, the last two uncorrectable
  localparam int unsigned SCRUB_SET_BASE = 12;
  localparam int unsigned SCRUB_PART = 9;
  localparam int unsigned SCRUB_PERIOD = 3;
  localparam int unsigned VICTIM_SET_BASE = 140;
  localparam int unsigned VICTIM_PART = 5;
  localparam longint LOAD_CYCLES = 8000;
  localparam int unsigned CLEAN_SET_BASE = 40;
  localparam int unsigned CLEAN_PART = 10;
  localparam int unsigned CLEAN_WAYS = 6;
  localparam longint APB_SLACK = 4;  // cycles either side of an APB access
  localparam longint RRESP_SPREAD = 200;  // R beats of one failed fill, at most
  localparam int unsigned BUFFER_ROW_BITS = 327;

  expected_event_t expected[$];
  event_line_t event_lines[$];
  longint cleared[3][NUM_SLICES];
  longint irq_cleared;
  bit stop_events;
  bit load_done;
  int unsigned record_reads;
  int unsigned bounded_reads;  // record reads with a nonzero least count
  int unsigned most_counted;
  int unsigned event_reads;

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "ecc_load_record_clears": set_budget(200, 1, 40_000);
      "ecc_load_scrub_misses": set_budget(400, 1, 40_000);
      "ecc_load_dirty_victims": set_budget(200, 1, 20_000);
      "ecc_load_clean_flips": set_budget(300, 2, 20_000);
      "ecc_load_buffer_flips": set_budget(200, 0, 20_000);
      default: ;
    endcase
    env.wait_ready();
    env.regs.clear_all_records();
    env.regs.irq_clear(32'hF);
    env.regs.irq_enable(32'h6);
    irq_cleared = env.cycle;
    foreach (cleared[which, slice]) cleared[which][slice] = env.cycle;
    case (variant)
      "ecc_load_record_clears": record_clears();
      "ecc_load_scrub_misses": scrub_misses();
      "ecc_load_dirty_victims": dirty_victims();
      "ecc_load_clean_flips": clean_flips();
      "ecc_load_buffer_flips": buffer_flips();
      default: fail($sformatf("unknown test %s", variant));
    endcase
    memory_errors_off();
    read_back_all();
    env.flush_at_end = variant == "ecc_load_dirty_victims";
  endtask

  // LOAD
  // Random traffic on sets 7 to 10 of every slice, clear of the sets the tests plant in
  function lgn_traffic_cfg load_config(int unsigned requests);
    lgn_traffic_cfg cfg = new();
    cfg.requests_per_port = requests;
    cfg.conflict_sets = 4;
    cfg.conflict_tags = 24;
    cfg.parts = '{0, 1, 2, 3};
    return cfg;
  endfunction

  // Requests of every port until each has sent its share, without waiting for the answers,
  // since the event lines keep the ports busy
  task send_load(lgn_traffic_cfg cfg);
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      automatic int unsigned port = index;
      fork
        env.traffic_on_port(cfg, port);
      join_none
    end
    wait fork;
  endtask

  function void memory_errors_on();
    foreach (env.mem[slice]) begin
      env.mem[slice].rresp_error_percent = 3;
      env.mem[slice].bresp_error_percent = 4;
      env.mem[slice].stray_r_percent = 1;
      env.mem[slice].stray_b_percent = 1;
    end
  endfunction

  function void memory_errors_off();
    foreach (env.mem[slice]) begin
      env.mem[slice].rresp_error_percent = 0;
      env.mem[slice].bresp_error_percent = 0;
      env.mem[slice].stray_r_percent = 0;
      env.mem[slice].stray_b_percent = 0;
    end
  endfunction

  // EXPECTED EVENTS
  function void add_event(longint earliest, longint latest, int unsigned which, int unsigned slice,
                          lgn_err_code_e code, longint info, bit optional = 1'b0);
    expected_event_t entry;
    entry.earliest = earliest;
    entry.latest = latest;
    entry.which = which;
    entry.slice = slice;
    entry.code = int'(code);
    entry.info = info;
    entry.optional = optional;
    expected.push_back(entry);
  endfunction

  // Memory events go to the uncorrectable record. A failed fill may be logged at either of
  // its R beats, and every event reaches its record within 16 cycles of the cycle after
  // its handshake.
  function void add_memory_events(ref expected_event_t list[$]);
    list = expected;
    foreach (env.mem[slice]) begin
      foreach (env.mem[slice].error_events[index]) begin
        lgn_axi_memory::error_event_t entry = env.mem[slice].error_events[index];
        expected_event_t memory_event;
        memory_event.earliest = entry.cycle;
        if (entry.code == ERR_AXI_RRESP) memory_event.earliest -= RRESP_SPREAD;
        memory_event.latest = entry.cycle + 17;
        memory_event.which = 2;
        memory_event.slice = slice;
        memory_event.code = int'(entry.code);
        memory_event.info = entry.info;
        memory_event.optional = 1'b0;
        list.push_back(memory_event);
      end
    end
  endfunction

  // Events that must have reached the record between a clear and a read, and those that
  // may have
  function void count_window(ref expected_event_t list[$], input int unsigned which,
                             int unsigned slice, longint start_cycle, longint end_cycle,
                             output int unsigned least, output int unsigned most);
    least = 0;
    most  = 0;
    foreach (list[index]) begin
      if (list[index].which != which || (slice < NUM_SLICES && list[index].slice != slice))
        continue;
      if (!list[index].optional && list[index].earliest > start_cycle + APB_SLACK &&
          list[index].latest < end_cycle - APB_SLACK)
        least++;
      if (list[index].latest >= start_cycle - APB_SLACK && list[index].earliest <= end_cycle + APB_SLACK)
        most++;
    end
  endfunction

  function bit event_possible(ref expected_event_t list[$], input int unsigned which,
                              int unsigned slice, longint start_cycle, longint end_cycle, int code,
                              logic [51:0] info);
    foreach (list[index]) begin
      if (list[index].which != which || list[index].slice != slice) continue;
      if (list[index].latest < start_cycle - APB_SLACK || list[index].earliest > end_cycle + APB_SLACK)
        continue;
      if ((code < 0 || list[index].code == code) && 52'(list[index].info) == info) return 1'b1;
    end
    return 1'b0;
  endfunction

  // RECORD CHECKS
  // Read one record and compare it with the events that can lie between its last clear and
  // the read: the count within bounds, VALID and OVERFLOW consistent with it, and the first
  // event one of those that may have come
  task check_record_window(int unsigned which, int unsigned slice, string what);
    expected_event_t list[$];
    addr_t base = lgn_reg_helper::record_base(which, slice);
    data_t status;
    data_t low;
    data_t high;
    longint status_cycle;
    longint info_cycle;
    int unsigned least;
    int unsigned most;
    int unsigned count;
    logic [51:0] info;

    env.regs.read_checked(base, status);
    status_cycle = env.apb.done_cycle;
    env.regs.read_checked(base + 4, low);
    env.regs.read_checked(base + 8, high);
    info_cycle = env.apb.done_cycle;
    info = {high[19:0], low};
    count = status[15:0];
    record_reads++;
    add_memory_events(list);
    count_window(list, which, slice, cleared[which][slice], status_cycle, least, most);
    if (count > most_counted) most_counted = count;
    if (least != 0) bounded_reads++;

    if (count < least || count > most)
      fail($sformatf(
           "%s: count %0d, expected %0d to %0d events since the clear at cycle %0d",
           what,
           count,
           least,
           most,
           cleared[which][slice]
           ));
    if (status[31] != (count != 0) || status[30] != (count > 1))
      fail($sformatf(
           "%s: status %h, VALID or OVERFLOW does not follow a count of %0d", what, status, count));
    if (status[31]) begin
      if (!event_possible(
              list, which, slice, cleared[which][slice], status_cycle, int'(status[28:24]), info
          ))
        fail($sformatf(
             "%s: first event code %0d info %h is none of the events since the clear",
             what,
             status[28:24],
             info
             ));
    end else begin
      if (status[28:24] != 0)
        fail($sformatf("%s: empty record with code %0d", what, status[28:24]));
      if (info != 0 && !event_possible(
              list, which, slice, cleared[which][slice], info_cycle, -1, info
          ))
        fail($sformatf("%s: empty record with info %h", what, info));
    end
  endtask

  // IRQ_STATUS bits 1 and 2 against the events since their last clear, and the error line
  // two cycles after a read that shows an enabled bit set
  task check_irq_window(data_t enable);
    expected_event_t list[$];
    data_t status;
    longint status_cycle;
    env.regs.irq_status(status);
    status_cycle = env.apb.done_cycle;
    add_memory_events(list);
    for (int unsigned which = 1; which <= 2; which++) begin
      int unsigned least;
      int unsigned most;
      count_window(list, which, NUM_SLICES, irq_cleared, status_cycle, least, most);
      if (least != 0 && !status[which])
        fail($sformatf(
             "IRQ_STATUS bit %0d clear with %0d events since its clear at cycle %0d",
             which,
             least,
             irq_cleared
             ));
      if (most == 0 && status[which])
        fail($sformatf(
             "IRQ_STATUS bit %0d set with no event since its clear at cycle %0d", which, irq_cleared
             ));
    end
    if (status[0] || status[3])
      fail($sformatf("IRQ_STATUS %h: request or maintenance bit set", status));
    if ((status & enable) != 0) begin
      env.wait_cycles(2);
      if (env.apb_vif.irq_error !== 1'b1)
        fail($sformatf("error interrupt low with IRQ_STATUS %h and IRQ_ENABLE %h", status, enable));
    end
  endtask

  // Reads and clears of records and interrupt bits at random moments until the load ends
  task record_traffic();
    data_t enable = 32'h6;
    while (!load_done) begin
      int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
      int unsigned which = lgn_random::range(1, 2);
      env.wait_cycles(lgn_random::percent(5) ? lgn_random::range(300, 800) : lgn_random::range(
                      0, 40));
      case (lgn_random::range(
          0, 9
      ))
        0, 1, 2: begin
          env.regs.clear_record(which, slice);
          cleared[which][slice] = env.apb.done_cycle;
        end
        3, 4, 5:
        check_record_window(
            which, slice, $sformatf(
            "%s record of slice %0d", (which == 1) ? "correctable" : "uncorrectable", slice));
        6: begin
          env.regs.irq_clear(32'h6);
          irq_cleared = env.apb.done_cycle;
        end
        7: check_irq_window(enable);
        8: begin
          enable = data_t'(2 * lgn_random::range(0, 3));
          env.regs.irq_enable(enable);
          if (enable == 0) begin
            env.wait_cycles(2);
            if (env.apb_vif.irq_error !== 1'b0) fail("error interrupt high with IRQ_ENABLE 0");
          end
        end
        default: env.regs.check_record(0, 0, "request record", -1, 0);
      endcase
    end
    env.regs.irq_enable(32'h6);
  endtask

  // EVENT LINES
  // Each line sits alone in its set, so in way 0, and only its own thread reads it. Before
  // every read of a correctable line one bit of one word is flipped, check bits included,
  // so the read finds exactly one correctable word and corrects it in place. An
  // uncorrectable line keeps its double-bit word, and every read of its beat logs one
  // event, also after a third flip in that word.
  task place_event_lines();
    lgn_tb_request requests[$];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < EVENT_LINES; index++) begin
        event_line_t   entry;
        lgn_tb_request request;
        entry.slice = slice;
        entry.set = EVENT_SET_BASE + index;
        entry.line = env.line_in(slice, entry.set, 0);
        entry.uncorrectable = index >= EVENT_LINES - 2;
        entry.beat = index % 2;
        entry.word = lgn_random::range(0, 3);
        event_lines.push_back(entry);
        // A clean line keeps its good copy in memory, which the model cannot express, so
        // every uncorrectable line is dirty
        if (index % 2 == 0 || entry.uncorrectable)
          request = lgn_tb_request::make_write(lgn_env::addr_of(entry.line), 63, 0);
        else request = lgn_tb_request::make_read(lgn_env::addr_of(entry.line), 63, 0);
        env.port[(slice+index)%NUM_PORTS].send(request);
        requests.push_back(request);
      end
    end
    foreach (requests[index]) wait_done(requests[index]);
    env.drain();
    foreach (event_lines[index]) begin
      event_line_t entry = event_lines[index];
      int unsigned first = lgn_random::range(0, 71);
      if (!entry.uncorrectable) continue;
      flip_data(entry.slice, entry.set, 0, entry.beat, entry.word, first);
      flip_data(entry.slice, entry.set, 0, entry.beat, entry.word, (first + lgn_random::range(1, 71
                )) % 72);
      env.model.poison_word(entry.line, entry.beat * 4 + entry.word);
    end
    env.wait_cycles(2);
  endtask

  // One read of an event line, after its flip, and the event that the read must log. A
  // third flip goes into an uncorrectable word only once a read of its beat has made it
  // sticky, because three flips in a fresh word can decode as correctable.
  task event_line_read(event_line_t entry, int unsigned port, inout bit sticky,
                       inout bit third_flip);
    lgn_tb_request request;
    int unsigned beat = lgn_random::range(0, 1);
    int unsigned word = lgn_random::range(0, 3);
    bit both_beats = !entry.uncorrectable || lgn_random::percent(70);
    if (!entry.uncorrectable) begin
      flip_data(entry.slice, entry.set, 0, beat, word, lgn_random::range(0, 71));
      env.wait_cycles(2);
    end else if (!third_flip && sticky && lgn_random::percent(10)) begin
      flip_data(entry.slice, entry.set, 0, entry.beat, entry.word, lgn_random::range(0, 71));
      third_flip = 1'b1;
      env.wait_cycles(2);
    end
    if (both_beats) request = lgn_tb_request::make_read(lgn_env::addr_of(entry.line), 63, 0);
    else
      request = lgn_tb_request::make_read(
          lgn_env::addr_of(entry.line, 32 * (1 - entry.beat)), 31, 0
      );
    env.port[port].send(request);
    expect_response(request, RSP_DATA, $sformatf("read of event line %h", entry.line));
    if (both_beats) sticky = 1'b1;
    event_reads++;
    if (!entry.uncorrectable)
      add_event(request.accept_cycle, request.done_cycle + 16, 1, entry.slice, ERR_DATA_CE,
                data_info(entry.set, 0, beat, word));
    else if (both_beats)
      add_event(request.accept_cycle, request.done_cycle + 16, 2, entry.slice, ERR_DATA_UE,
                data_info(entry.set, 0, entry.beat, entry.word));
    // Give the in-place write of the correction time before the next flip
    env.wait_cycles(4);
  endtask

  task event_line_reads(event_line_t entry, int unsigned port);
    bit sticky = 1'b0;
    bit third_flip = 1'b0;
    while (!stop_events) begin
      event_line_read(entry, port, sticky, third_flip);
      env.wait_cycles(lgn_random::range(0, 150));
    end
  endtask

  task start_event_lines();
    foreach (event_lines[index]) begin
      automatic event_line_t entry = event_lines[index];
      automatic int unsigned port = (index * 3) % NUM_PORTS;
      fork
        event_line_reads(entry, port);
      join_none
    end
  endtask

  // One read of every event line at once with nothing else running, counted exactly
  task event_round();
    foreach (event_lines[index]) begin
      automatic event_line_t entry = event_lines[index];
      automatic int unsigned port = index % NUM_PORTS;
      automatic bit sticky = 1'b1;
      automatic bit third_flip = 1'b1;
      fork
        event_line_read(entry, port, sticky, third_flip);
      join_none
    end
    wait fork;
  endtask

  // ERROR RECORDS UNDER CLEARS
  // Every slice logs correctable and uncorrectable data events from its event lines, and
  // memory errors and stray beats from the random traffic, while the records and
  // IRQ_STATUS are cleared and read at random moments. Each read must count every event
  // that surely lay between the clear and the read and none that could not. Once the load
  // has ended, every record is cleared and one more read of every event line must be
  // counted exactly.
  task record_clears();
    lgn_traffic_cfg cfg = load_config(100);
    longint load_start;
    expected_event_t list[$];
    place_event_lines();
    memory_errors_on();
    load_start = env.cycle;
    fork
      begin
        while (env.cycle - load_start < LOAD_CYCLES) send_load(cfg);
        load_done = 1'b1;
      end
      begin
        start_event_lines();
        while (!load_done) env.wait_cycles(1);
        stop_events = 1'b1;
        wait fork;
      end
      record_traffic();
    join
    memory_errors_off();
    env.drain();
    lgn_report::info($sformatf(
                     "%0d event line reads, %0d record reads (%0d with a lower bound above 0), largest count %0d",
                     event_reads,
                     record_reads,
                     bounded_reads,
                     most_counted
                     ));

    // Exact round
    env.regs.clear_all_records();
    env.regs.irq_clear(32'h6);
    foreach (cleared[which, slice]) cleared[which][slice] = env.apb.done_cycle;
    irq_cleared = env.apb.done_cycle;
    expected.delete();
    foreach (env.mem[slice]) env.mem[slice].error_events.delete();
    fork
      event_round();
    join
    settle();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned which = 1; which <= 2; which++) begin
        int unsigned least;
        int unsigned most;
        count_window(expected, which, slice, 0, env.cycle + 100, least, most);
        env.regs.check_record(which, slice, $sformatf(
                              "slice %0d record %0d after the last round", slice, which), -1, least,
                              -1, least > 1);
        check_record_window(which, slice, $sformatf(
                            "slice %0d record %0d after the last round", slice, which));
      end
    end
    env.regs.check_record(0, 0, "request record after the last round", -1, 0);
    expect_error_irq(32'h6, "interrupt after the last round");
  endtask

  // PATROL SCRUB BESIDE MISSES
  // Partition 9 holds four lines in each of sets 12 to 19 of every slice, and no request
  // goes there. Planted flips: one correctable word in sets 12 to 15, a double-bit word
  // in set 16, a correctable tag entry in set 17, a replacement parity error in set 18
  // and an uncorrectable tag entry in set 19, whose dirty line is lost. The scrubber runs
  // every three cycles while the random traffic misses and evicts in sets 7 to 10 and
  // single-bit flips land in those sets, at most one per row. Each planted correctable
  // error is logged exactly once, the lost line exactly once, the double-bit word once per
  // pass, and each traffic flip at most once.
  task scrub_misses();
    lgn_traffic_cfg cfg = load_config(60);
    lgn_tb_request requests[$];
    int unsigned fills_before[$];
    bit flipped[string];
    int unsigned traffic_flips = 0;
    int unsigned loaded_events;
    int unsigned entry_width = tag_entry_width();
    longint scrub_start;
    longint scrub_cycles;
    longint pass_cycles = longint'(env.sets + NUM_WAYS * cfg.conflict_sets + 32) * SCRUB_PERIOD;
    int unsigned passes;
    int unsigned words[NUM_SLICES][5];
    data_t value;

    // Scrub lines
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        automatic int unsigned set = SCRUB_SET_BASE + index;
        automatic int unsigned slice_index = slice;
        automatic int unsigned port = (slice + index) % NUM_PORTS;
        automatic bit dirty = index % 2 == 0 || index == 7;
        fork
          for (int unsigned k = 0; k < 4; k++) begin
            lgn_tb_request request;
            line_addr_t line = env.line_in(slice_index, set, k);
            if (dirty) write(port, line, SCRUB_PART, request);
            else read(port, line, SCRUB_PART, request);
          end
        join_none
      end
    end
    wait fork;
    env.drain();

    // Planted flips
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned first = lgn_random::range(0, entry_width - 1);
      for (int unsigned index = 0; index < 4; index++) begin
        words[slice][index] = lgn_random::range(0, 3);
        flip_data(slice, SCRUB_SET_BASE + index, index, index % 2, words[slice][index],
                  lgn_random::range(0, 71));
        add_event(0, 0, 1, slice, ERR_DATA_CE, data_info(
                  SCRUB_SET_BASE + index, index, index % 2, words[slice][index]));
      end
      words[slice][4] = lgn_random::range(0, 3);
      flip_data(slice, SCRUB_SET_BASE + 4, 1, 1, words[slice][4], 5);
      flip_data(slice, SCRUB_SET_BASE + 4, 1, 1, words[slice][4], 66);
      env.model.poison_word(env.line_in(slice, SCRUB_SET_BASE + 4, 1), 4 + words[slice][4]);
      flip_tag(slice, SCRUB_SET_BASE + 5, 2, lgn_random::range(0, entry_width - 1));
      add_event(0, 0, 1, slice, ERR_TAG_CE, way_info(SCRUB_SET_BASE + 5, 2));
      flip_repl(slice, SCRUB_SET_BASE + 6, 3 * 10 + lgn_random::range(0, 9));
      add_event(0, 0, 1, slice, ERR_REPL_PARITY, way_info(SCRUB_SET_BASE + 6, 3));
      flip_tag(slice, SCRUB_SET_BASE + 7, 0, first);
      flip_tag(slice, SCRUB_SET_BASE + 7, 0, (first + lgn_random::range(1, entry_width - 1
               )) % entry_width);
      add_event(0, 0, 2, slice, ERR_TAG_UE, way_info(SCRUB_SET_BASE + 7, 0));
      begin
        line_addr_t lost = env.line_in(slice, SCRUB_SET_BASE + 7, 0);
        env.model.expected[lost] = env.image.get(lost).copy();
      end
    end
    env.wait_cycles(2);

    // Load, scrubber and traffic flips
    env.regs.set_scrub(SCRUB_PERIOD);
    scrub_start = env.apb.done_cycle;
    fork
      begin
        while (env.cycle - scrub_start < 4 * pass_cycles) env.random_traffic(cfg);
        load_done = 1'b1;
      end
      while (!load_done) begin
        int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
        int unsigned kind = lgn_random::range(0, 2);
        int unsigned set = cfg.conflict_set_base + lgn_random::range(0, cfg.conflict_sets - 1);
        int unsigned bank = 0;
        int unsigned row = set;
        int unsigned bit_index;
        longint info;
        lgn_err_code_e code;
        string key;
        env.wait_cycles(lgn_random::range(10, 40));
        case (kind)
          0: begin
            bit_index = lgn_random::range(0, NUM_WAYS * entry_width - 1);
            info = way_info(set, bit_index / entry_width);
            code = ERR_TAG_CE;
          end
          1: begin
            bit_index = lgn_random::range(0, NUM_WAYS * 10 + 67);
            info = way_info(set, (bit_index < NUM_WAYS * 10) ? bit_index / 10 : 0);
            code = ERR_REPL_PARITY;
          end
          default: begin
            int unsigned way = lgn_random::range(0, NUM_WAYS - 1);
            int unsigned beat = lgn_random::range(0, 1);
            bank = 2 * beat + set % 2;
            row = (set / 2) * NUM_WAYS + way;
            bit_index = lgn_random::range(0, 4 * 72 - 1);
            info = data_info(set, way, beat, bit_index / 72);
            code = ERR_DATA_CE;
          end
        endcase
        key = $sformatf("%0d.%0d.%0d.%0d", slice, kind, bank, row);
        if (flipped.exists(key)) continue;
        flipped[key] = 1'b1;
        env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::ram_kind_e'(kind), bank), row,
                 bit_index);
        add_event(0, 0, 1, slice, code, info, 1'b1);
        traffic_flips++;
      end
    join
    loaded_events = 0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      bit valid;
      lgn_err_code_e code;
      int unsigned count;
      logic [51:0] info;
      env.regs.read_record(2, slice, valid, code, count, info);
      loaded_events += count;
    end
    lgn_report::info($sformatf(
                     "%0d uncorrectable events in all slices by the end of the traffic",
                     loaded_events
                     ));
    env.drain();

    // Under load a scrub step can get as little as one slot in 16, so the planted errors
    // are only sure to be reached by a pass that runs after the traffic, with margin
    env.wait_cycles(2 * pass_cycles);
    env.regs.set_scrub(0);
    scrub_cycles = env.apb.done_cycle - scrub_start;
    settle();
    passes = scrub_cycles / (longint'(SCRUB_PERIOD) * env.sets) + 1;
    lgn_report::info($sformatf(
                     "scrubber ran %0d cycles, at most %0d passes, %0d traffic flips",
                     scrub_cycles,
                     passes,
                     traffic_flips
                     ));

    // Records
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned least;
      int unsigned most;
      bit valid;
      lgn_err_code_e code;
      int unsigned count;
      logic [51:0] info;
      count_window(expected, 1, slice, -100, 100, least, most);
      env.regs.read_record(1, slice, valid, code, count, info);
      if (count < least || count > most)
        fail($sformatf(
             "slice %0d correctable record: count %0d, expected %0d to %0d",
             slice,
             count,
             least,
             most
             ));
      if (!event_possible(expected, 1, slice, 0, 0, int'(code), info))
        fail($sformatf(
             "slice %0d correctable record: first event %s info %h was not planted",
             slice,
             code.name(),
             info
             ));
      lgn_report::info($sformatf(
                       "slice %0d: %0d correctable events, %0d planted and %0d traffic flips",
                       slice,
                       count,
                       least,
                       most - least
                       ));
      env.regs.read_record(2, slice, valid, code, count, info);
      lgn_report::info($sformatf("slice %0d: %0d uncorrectable events", slice, count));
      if (count < 2 || count > passes + 1)
        fail(
            $sformatf(
            "slice %0d uncorrectable record: count %0d, expected 2 to %0d", slice, count, passes + 1
            ));
      if (!(code == ERR_TAG_UE && info == 52'(way_info(
              SCRUB_SET_BASE + 7, 0
          ))) && !(code == ERR_DATA_UE && info == 52'(data_info(
              SCRUB_SET_BASE + 4, 1, 1, words[slice][4]
          ))))
        fail($sformatf(
             "slice %0d uncorrectable record: first event %s info %h was not planted",
             slice,
             code.name(),
             info
             ));
      read_counter(slice, CNT_OCC, SCRUB_PART, value);
      if (value != 31)
        fail($sformatf(
             "slice %0d partition %0d occupancy %0d, expected 31 after the lost line",
             slice,
             SCRUB_PART,
             value
             ));
    end
    env.regs.check_record(0, 0, "request record", -1, 0);
    expect_error_irq(32'h6, "interrupt after the scrub");

    // Every scrub line but the lost one still hits, with the data of the model
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          line_addr_t line = env.line_in(slice, SCRUB_SET_BASE + index, k);
          lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
          fills_before.push_back(env.mem[slice].reads_of(line));
          env.port[(slice+index+k)%NUM_PORTS].send(request);
          requests.push_back(request);
        end
      end
    end
    foreach (requests[index]) begin
      line_addr_t line = requests[index].line();
      int unsigned slice = requests[index].slice();
      int unsigned wanted = fills_before[index] + ((line == env.line_in(
          slice, SCRUB_SET_BASE + 7, 0
      )) ? 1 : 0);
      expect_response(requests[index], RSP_DATA, $sformatf("read of scrub line %h", line));
      if (env.mem[slice].reads_of(line) != wanted)
        fail($sformatf(
             "scrub line %h read from memory %0d times, expected %0d",
             line,
             env.mem[slice].reads_of(
                 line
             ),
             wanted
             ));
    end
  endtask

  // DIRTY VICTIMS WITH FLIPS
  // Partition 5 writes sixteen lines into each of sets 140 and 141 of every slice, in order,
  // so way 0 is the victim of the next miss there. Its line gets a double-bit word in one
  // beat and a single-bit flip in the other. A line alone in set 142 gets a double-bit
  // word in beat 0, and one alone in set 143 a double-bit word in beat 1. Random traffic
  // then runs with memory errors and stray beats, and at random moments each victim set
  // takes a read miss, each set 142 line a write of all eight bytes of its bad word and
  // each set 143 line a write of fewer. The write-back must carry WUSER on the bad beat
  // and the corrected other beat, a later read must see memory's poison, the fully
  // written word must read clean and the partly written one poisoned, and each slice must
  // log exactly two correctable and four uncorrectable data events beside its memory
  // events.
  task dirty_victims();
    lgn_traffic_cfg cfg = load_config(100);
    int unsigned partial_words[NUM_SLICES];
    cfg.poison_percent = 5;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        automatic int unsigned set = VICTIM_SET_BASE + index;
        automatic int unsigned slice_index = slice;
        automatic int unsigned port = (slice + index) % NUM_PORTS;
        fork
          begin
            lgn_tb_request request;
            for (int unsigned k = 0; k < NUM_WAYS; k++)
            write(port, env.line_in(slice_index, set, k), VICTIM_PART, request);
            write(port, env.line_in(slice_index, set + 2, 0), VICTIM_PART, request);
          end
        join_none
      end
    end
    wait fork;
    env.drain();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      line_addr_t merged = env.line_in(slice, VICTIM_SET_BASE + 2, 0);
      line_addr_t partial = env.line_in(slice, VICTIM_SET_BASE + 3, 0);
      for (int unsigned index = 0; index < 2; index++) begin
        int unsigned set = VICTIM_SET_BASE + index;
        int unsigned beat = index;
        int unsigned bad_word = lgn_random::range(0, 3);
        int unsigned fixed_word = lgn_random::range(0, 3);
        int unsigned first = lgn_random::range(0, 71);
        line_addr_t  victim = env.line_in(slice, set, 0);
        flip_data(slice, set, 0, beat, bad_word, first);
        flip_data(slice, set, 0, beat, bad_word, (first + lgn_random::range(1, 71)) % 72);
        flip_data(slice, set, 0, 1 - beat, fixed_word, lgn_random::range(0, 71));
        env.model.poison_word(victim, beat * 4 + bad_word);
        add_event(0, 0, 2, slice, ERR_DATA_UE, data_info(set, 0, beat, bad_word));
        add_event(0, 0, 1, slice, ERR_DATA_CE, data_info(set, 0, 1 - beat, fixed_word));
      end
      flip_data(slice, VICTIM_SET_BASE + 2, 0, 0, 2, 10);
      flip_data(slice, VICTIM_SET_BASE + 2, 0, 0, 2, 70);
      env.model.poison_word(merged, 2);
      add_event(0, 0, 2, slice, ERR_DATA_UE, data_info(VICTIM_SET_BASE + 2, 0, 0, 2));
      partial_words[slice] = lgn_random::range(0, 3);
      flip_data(slice, VICTIM_SET_BASE + 3, 0, 1, partial_words[slice], 3);
      flip_data(slice, VICTIM_SET_BASE + 3, 0, 1, partial_words[slice], 40);
      env.model.poison_word(partial, 4 + partial_words[slice]);
      add_event(0, 0, 2, slice, ERR_DATA_UE, data_info(
                VICTIM_SET_BASE + 3, 0, 1, partial_words[slice]));
    end
    env.wait_cycles(2);

    memory_errors_on();
    fork
      begin
        env.random_traffic(cfg);
        load_done = 1'b1;
      end
      begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          for (int unsigned index = 0; index < 2; index++) begin
            automatic int unsigned set = VICTIM_SET_BASE + index;
            automatic int unsigned slice_index = slice;
            fork
              evict_victim(slice_index, set);
            join_none
          end
          begin
            automatic int unsigned slice_index = slice;
            fork
              merge_write(slice_index);
              partial_write(slice_index, partial_words[slice_index]);
            join_none
          end
        end
        wait fork;
      end
    join
    memory_errors_off();
    env.drain();
    settle();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      expected_event_t list[$];
      int unsigned least;
      int unsigned most;
      add_memory_events(list);
      for (int unsigned which = 1; which <= 2; which++) begin
        bit valid;
        lgn_err_code_e code;
        int unsigned count;
        logic [51:0] info;
        count_window(list, which, slice, -RRESP_SPREAD - 100, env.cycle, least, most);
        env.regs.read_record(which, slice, valid, code, count, info);
        if (count != least || least != most)
          fail($sformatf("slice %0d record %0d: count %0d, expected %0d", slice, which, count, least
               ));
        if (!event_possible(list, which, slice, -RRESP_SPREAD, env.cycle, int'(code), info))
          fail($sformatf(
               "slice %0d record %0d: first event %s info %h is none of the events",
               slice,
               which,
               code.name(),
               info
               ));
      end
    end
    env.regs.check_record(0, 0, "request record", -1, 0);
    expect_error_irq(32'h6, "interrupt after the victims");
  endtask

  task evict_victim(int unsigned slice, int unsigned set);
    line_addr_t victim = env.line_in(slice, set, 0);
    lgn_tb_request request;
    int unsigned port = lgn_random::range(0, NUM_PORTS - 1);
    env.wait_cycles(lgn_random::range(50, 1500));
    read(port, env.line_in(slice, set, NUM_WAYS), VICTIM_PART, request);
    while (env.mem[slice].writes_of(
        victim
    ) == 0 || (env.mem[slice].writes_open.exists(
        victim
    ) && env.mem[slice].writes_open[victim] != 0))
      env.wait_cycles(1);
    if (!env.model.lost_w_cycle.exists(victim)) memory_matches(victim, "written-back victim");
    read((port + 1) % NUM_PORTS, victim, VICTIM_PART, request);
  endtask

  task merge_write(int unsigned slice);
    line_addr_t line = env.line_in(slice, VICTIM_SET_BASE + 2, 0);
    lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(line, 16), 7, VICTIM_PART);
    int unsigned port = lgn_random::range(0, NUM_PORTS - 1);
    env.wait_cycles(lgn_random::range(50, 1500));
    env.port[port].execute(request);
    read((port + 3) % NUM_PORTS, line, VICTIM_PART, request);
    if (request.rpoison[0]) fail($sformatf("line %h: rewritten word still poisoned", line));
  endtask

  // Fewer than eight bytes of the bad word leave it poisoned
  task partial_write(int unsigned slice, int unsigned word);
    line_addr_t line = env.line_in(slice, VICTIM_SET_BASE + 3, 0);
    int unsigned len = lgn_random::range(0, 6);
    int unsigned offset = 32 + 8 * word + lgn_random::range(0, 7 - len);
    lgn_tb_request request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), len,
                                                        VICTIM_PART);
    int unsigned port = lgn_random::range(0, NUM_PORTS - 1);
    env.wait_cycles(lgn_random::range(50, 1500));
    env.port[port].execute(request);
    read((port + 5) % NUM_PORTS, line, VICTIM_PART, request);
    if (!request.rpoison[1]) fail($sformatf("line %h: partly written word read clean", line));
  endtask

  // FLIPS DURING A CLEAN
  // Partition 10 writes six lines into each of sets 40 to 47 of every slice, and a clean
  // of partition 10 starts while the random traffic runs. Until the walk has written back
  // every one of those lines, single-bit flips land at random moments in their data rows
  // and in the tag rows of their sets, at most one per row, while reads hit the lines and
  // partial writes and stashes hit the lines of the odd sets. The rest of the walk runs
  // without traffic. Every read must see corrected data, and once the clean is done
  // memory must hold the corrected data of every line of an even set. Afterwards every
  // line is read in full, so every flip that still sits in its row is found. A data flip
  // in an even set is logged exactly once, because nothing writes those rows but a
  // correction. Any other flip is logged at most once, since a row write that read the
  // row before the flip may overwrite it.
  task clean_flips();
    lgn_traffic_cfg cfg = load_config(60);
    lgn_tb_request requests[$];
    line_addr_t clean_lines[$];
    int unsigned writes_before[$];
    bit flipped[string];
    bit slverr;
    bit done;
    int unsigned flips = 0;
    longint walk_start;
    longint walk_passed;

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        automatic int unsigned set = CLEAN_SET_BASE + index;
        automatic int unsigned slice_index = slice;
        automatic int unsigned port = (slice + index) % NUM_PORTS;
        for (int unsigned k = 0; k < CLEAN_WAYS; k++)
        clean_lines.push_back(env.line_in(slice, set, k));
        fork
          begin
            lgn_tb_request request;
            for (int unsigned k = 0; k < CLEAN_WAYS; k++)
            write(port, env.line_in(slice_index, set, k), CLEAN_PART, request);
          end
        join_none
      end
    end
    wait fork;
    env.drain();
    foreach (clean_lines[index])
    writes_before.push_back(env.mem[slice_of_line(clean_lines[index])].writes_of(clean_lines[index]));

    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_PART, CLEAN_PART, '0, slverr);
    walk_start = env.apb.done_cycle;
    if (slverr) begin
      fail("clean of partition 10 refused");
      return;
    end
    fork
      begin
        wait_walk_passed(clean_lines, writes_before);
        walk_passed = env.cycle;
        load_done = 1'b1;
      end
      while (!load_done) send_load(cfg);
      while (!load_done) begin
        int unsigned slice = lgn_random::range(0, NUM_SLICES - 1);
        int unsigned index = lgn_random::range(0, 7);
        int unsigned set = CLEAN_SET_BASE + index;
        int unsigned way = lgn_random::range(0, CLEAN_WAYS - 1);
        int unsigned beat = lgn_random::range(0, 1);
        bit tag = lgn_random::percent(20);
        string key = tag ? $sformatf(
            "%0d.tag.%0d", slice, set
        ) : $sformatf(
            "%0d.%0d.%0d.%0d", slice, set, way, beat
        );
        env.wait_cycles(lgn_random::range(4, 30));
        if (load_done || flipped.exists(key)) continue;
        flipped[key] = 1'b1;
        flips++;
        if (tag) begin
          flip_tag(slice, set, way, lgn_random::range(0, tag_entry_width() - 1));
          add_event(0, 0, 1, slice, ERR_TAG_CE, way_info(set, way), 1'b1);
        end else begin
          int unsigned bit_index = lgn_random::range(0, 4 * 72 - 1);
          env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_DATA, 2 * beat + set % 2),
                   (set / 2) * NUM_WAYS + way, bit_index);
          add_event(0, 0, 1, slice, ERR_DATA_CE, data_info(set, way, beat, bit_index / 72),
                    index % 2 != 0);
        end
      end
      begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          automatic int unsigned slice_index = slice;
          fork
            clean_set_hits(slice_index);
          join_none
        end
        wait fork;
      end
    join
    lgn_report::info($sformatf(
                     "walk passed the clean sets %0d cycles after the command, %0d flips",
                     walk_passed - walk_start,
                     flips
                     ));
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    lgn_report::info($sformatf("clean done %0d cycles after the command",
                               env.regs.maint_done_cycle - walk_start));
    foreach (clean_lines[index]) begin
      if (env.set_of_line(clean_lines[index]) % 2 == 0)
        memory_matches(clean_lines[index], "line of an even set after the clean");
    end
    env.drain();

    // Every line in full, so every flip still in its row is found
    foreach (clean_lines[index]) begin
      lgn_tb_request request = lgn_tb_request::make_read(lgn_env::addr_of(clean_lines[index]), 63,
                                                         0);
      env.port[index%NUM_PORTS].send(request);
      requests.push_back(request);
    end
    foreach (requests[index]) expect_response(requests[index], RSP_DATA, "read of a clean line");
    settle();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned least;
      int unsigned most;
      bit valid;
      lgn_err_code_e code;
      int unsigned count;
      logic [51:0] info;
      count_window(expected, 1, slice, -100, 100, least, most);
      env.regs.read_record(1, slice, valid, code, count, info);
      lgn_report::info(
          $sformatf(
          "slice %0d: %0d correctable events, %0d to %0d expected", slice, count, least, most));
      if (count < least || count > most)
        fail($sformatf(
             "slice %0d correctable record: count %0d, expected %0d to %0d",
             slice,
             count,
             least,
             most
             ));
      if (count != 0 && !event_possible(expected, 1, slice, 0, 0, int'(code), info))
        fail($sformatf(
             "slice %0d correctable record: first event %s info %h was not planted",
             slice,
             code.name(),
             info
             ));
      env.regs.check_record(2, slice, $sformatf("slice %0d uncorrectable record", slice), -1, 0);
    end
    env.regs.check_record(0, 0, "request record", -1, 0);
  endtask

  // The walk has written back every line of the clean sets since the command
  task wait_walk_passed(line_addr_t lines[$], int unsigned writes_before[$]);
    longint limit = env.cycle + env.regs.maint_limit();
    bit passed = 1'b0;
    while (!passed) begin
      passed = 1'b1;
      foreach (lines[index]) begin
        if (env.mem[slice_of_line(lines[index])].writes_of(lines[index]) == writes_before[index])
          passed = 1'b0;
      end
      if (env.cycle > limit) begin
        fail("the clean did not write back every line of partition 10");
        return;
      end
      env.wait_cycles(8);
    end
  endtask

  // FLIPS IN THE LINE BUFFER
  // Random traffic with misses, dirty victims and memory errors runs on every port. When
  // a slice's AR or AW handshake shows a tracker at work, a single-bit flip lands at
  // random in one beat of its request line or victim line, data or strobe word, at most
  // one per buffer row for the whole test, so no row ever holds two. Every read and every
  // line read back must see corrected data, and no flip may reach the uncorrectable
  // record, which must count exactly the memory events. A buffer row can be read any
  // number of times, so the correctable count has no bound, but its first event must be
  // one of the flips.
  task buffer_flips();
    lgn_traffic_cfg cfg = load_config(400);
    expected_event_t list[$];
    bit flipped[string];
    int unsigned flips = 0;
    int unsigned corrected = 0;
    int unsigned memory_events = 0;
    data_t wanted = 0;
    memory_errors_on();
    fork
      begin
        env.random_traffic(cfg);
        load_done = 1'b1;
      end
      while (!load_done) begin
        @(negedge env.clock_vif.clk_i);
        #2;
        foreach (env.mem[slice]) begin
          bit address_read = env.mem[slice].vif.ar_valid && env.mem[slice].vif.ar_ready;
          bit address_write = env.mem[slice].vif.aw_valid && env.mem[slice].vif.aw_ready;
          int unsigned tracker;
          int unsigned bank;
          int unsigned bit_index;
          string key;
          if (!(address_read || address_write) || !lgn_random::percent(50)) continue;
          tracker = address_read ? int'(env.mem[slice].vif.ar.id) : int'(env.mem[slice].vif.aw.id);
          bank = address_read ? lgn_random::range(0, 1) : lgn_random::range(2, 3);
          key = $sformatf("%0d.%0d.%0d", slice, tracker, bank);
          if (flipped.exists(key)) continue;
          flipped[key] = 1'b1;
          bit_index = lgn_random::range(0, BUFFER_ROW_BITS - 1);
          env.flip(lgn_fault_pkg::ram_id(slice, lgn_fault_pkg::RAM_LBUF, bank), tracker,
                   bit_index);
          add_event(0, 0, 1, slice, ERR_LBUF_CE,
                    buffer_info(tracker, bank / 2, bank % 2, (bit_index < 288) ? bit_index / 72 : 4),
                    1'b1);
          flips++;
        end
      end
    join
    memory_errors_off();
    env.drain();
    settle();
    lgn_report::info($sformatf("%0d line buffer flips", flips));

    add_memory_events(list);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned least;
      int unsigned most;
      bit valid;
      lgn_err_code_e code;
      int unsigned count;
      logic [51:0] info;

      count_window(list, 2, slice, -RRESP_SPREAD - 100, env.cycle, least, most);
      env.regs.read_record(2, slice, valid, code, count, info);
      memory_events += count;
      if (count != least || least != most)
        fail($sformatf(
             "slice %0d uncorrectable record: count %0d, expected the %0d memory events",
             slice,
             count,
             least
             ));
      if (valid && !event_possible(list, 2, slice, -RRESP_SPREAD, env.cycle, int'(code), info))
        fail($sformatf(
             "slice %0d uncorrectable record: first event %s info %h is none of the memory events",
             slice,
             code.name(),
             info
             ));

      env.regs.read_record(1, slice, valid, code, count, info);
      corrected += count;
      lgn_report::info($sformatf("slice %0d: %0d correctable events", slice, count));
      if (valid != (count != 0))
        fail($sformatf("slice %0d correctable record: valid %0b with count %0d", slice, valid, count
             ));
      if (valid && !event_possible(list, 1, slice, 0, 0, int'(code), info))
        fail($sformatf(
             "slice %0d correctable record: first event %s info %h is none of the flips",
             slice,
             code.name(),
             info
             ));
    end
    env.regs.check_record(0, 0, "request record", -1, 0);
    if (corrected != 0) wanted |= 32'h2;
    if (memory_events != 0) wanted |= 32'h4;
    expect_irq_status(wanted, 32'hF, "interrupt causes after the buffer flips");
    lgn_report::info($sformatf(
                     "%0d correctable and %0d memory events in all slices", corrected, memory_events));
  endtask

  // Reads of every line of partition 10 in one slice, and partial writes and stashes of
  // the lines in odd sets, each inside one beat and short of the whole beat
  task clean_set_hits(int unsigned slice);
    while (!load_done) begin
      int unsigned index = lgn_random::range(0, 7);
      line_addr_t line = env.line_in(
          slice, CLEAN_SET_BASE + index, lgn_random::range(0, CLEAN_WAYS - 1)
      );
      int unsigned port = lgn_random::range(0, NUM_PORTS - 1);
      lgn_tb_request request;
      if (index % 2 != 0 && lgn_random::percent(40)) begin
        int unsigned offset = 32 * lgn_random::range(0, 1) + lgn_random::range(0, 16);
        int unsigned len = lgn_random::range(0, 14);
        if (lgn_random::percent(50))
          request = lgn_tb_request::make_write(lgn_env::addr_of(line, offset), len, CLEAN_PART);
        else request = lgn_tb_request::make_stash(lgn_env::addr_of(line, offset), len, CLEAN_PART);
      end else begin
        request = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, CLEAN_PART);
      end
      env.port[port].send(request);
      wait_done(request);
      env.wait_cycles(lgn_random::range(0, 40));
    end
  endtask
endclass
