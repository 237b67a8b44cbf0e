// Bit flips in the tag and data arrays through the RAM models
class lgn_test_ecc extends lgn_test;
  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  function int unsigned tag_code_width();
    return 7 + 1 + 1 + PART_W + (LINE_ADDR_W - $clog2(env.sets));
  endfunction

  // Way of a line as the replacement model holds it, -1 when absent
  function int way_of(line_addr_t line);
`ifdef LGN_REPL_MODEL
    return env.model.repl[slice_of_line(line)].lookup(line);
`else
    fail("this test needs the replacement model");
    return -1;
`endif
  endfunction

  // Flip one stored bit of a line's data: beat, word of the beat, bit of the 72-bit word
  function void flip_data(line_addr_t line, int unsigned beat, int unsigned word,
                          int unsigned bit_index);
    int unsigned set = env.set_of_line(line);
    int way = way_of(line);
    int unsigned bank = 2 * beat + (set % 2);
    if (way < 0) begin
      fail($sformatf("line %h is not resident in the model", line));
      return;
    end
    env.flip(lgn_fault_pkg::ram_id(slice_of_line(line), lgn_fault_pkg::RAM_DATA, bank),
             (set / 2) * NUM_WAYS + way, word * DATA_CODE_W + bit_index);
  endfunction

  task install(int unsigned port, line_addr_t line, bit dirty, int unsigned part = 0);
    lgn_tb_request request;
    env.model.exact = 1;
    if (dirty) write(port, line, part, request);
    else read(port, line, part, request);
    while (!env.mem[slice_of_line(line)].idle()) env.wait_cycles(1);
    env.model.exact = 0;
  endtask

  task expect_record(int unsigned which, int unsigned slice, lgn_err_code_e code, string what);
    bit valid;
    lgn_err_code_e seen;
    int unsigned count;
    logic [51:0] info;
    env.regs.read_record(which, slice, valid, seen, count, info);
    if (!valid || seen != code)
      fail($sformatf(
           "%s: record valid %0b code %s, expected %s", what, valid, seen.name(), code.name()));
  endtask

  virtual task run();
    env.wait_ready();
    case (variant)
      "single_bit_race": single_bit_race();
      "double_bit_partial_write": double_bit_partial_write();
      "poison_flip": poison_flip();
      "tag_double_busy": tag_double_busy();
      "tag_double_occupancy": tag_double_occupancy();
      default: fail($sformatf("unknown ECC variant %s", variant));
    endcase
    env.flush_at_end = 1;
  endtask

  // A correctable error, then a read and a partial write of that beat in one cycle
  task single_bit_race();
    for (int unsigned round = 0; round < 6; round++) begin
      line_addr_t line = env.line_in(1, 30 + round, 0);
      lgn_tb_request reader;
      lgn_tb_request writer;
      install(0, line, round % 2);
      flip_data(line, round % 2, 1, 5 + round);
      env.wait_cycles(2);
      reader = lgn_tb_request::make_read(lgn_env::addr_of(line), 63, 0);
      writer = lgn_tb_request::make_write(lgn_env::addr_of(line, (round % 2) * 32 + 8), 3, 0);
      env.port[0].send(reader);
      env.port[1].send(writer);
      while (!reader.done || !writer.done) env.wait_cycles(1);
      read_expect(2, line, 1'b1, "line after the correction");
    end
    expect_record(1, 1, ERR_DATA_CE, "slice 1 correctable record");
  endtask

  // A partial write into a word with a double-bit error keeps it poisoned
  task double_bit_partial_write();
    line_addr_t line = env.line_in(2, 50, 0);
    lgn_tb_request request;
    install(0, line, 1'b1);
    flip_data(line, 0, 0, 3);
    flip_data(line, 0, 0, 9);
    env.model.poison_word(line, 0);
    env.wait_cycles(2);
    env.port[0].execute(lgn_tb_request::make_write(lgn_env::addr_of(line, 2), 3, 0));
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("beat with a partly written double-bit word is not poisoned");
    expect_record(2, 2, ERR_DATA_UE, "slice 2 uncorrectable record");
    env.port[0].execute(lgn_tb_request::make_write(lgn_env::addr_of(line, 0), 7, 0));
    read(1, line, 0, request);
    if (request.rpoison[0])
      fail("beat still poisoned after all eight bytes of the word were written");

    // A double-bit word in a dirty line must leave with WUSER set
    flip_data(line, 1, 2, 0);
    flip_data(line, 1, 2, 40);
    env.model.poison_word(line, 6);
  endtask

  // A poisoned word with one more flipped bit must still read as poisoned
  task poison_flip();
    line_addr_t line = env.line_in(3, 51, 0);
    lgn_tb_request request;
    install(0, line, 1'b0);
    request = lgn_tb_request::make_write(lgn_env::addr_of(line), 63, 0);
    request.beat_poison[0] = 1;
    env.port[0].execute(request);
    flip_data(line, 0, 0, 0);
    flip_data(line, 0, 3, 70);
    env.wait_cycles(2);
    read(1, line, 0, request);
    if (!request.rpoison[0]) fail("poisoned beat with one flipped bit read as clean");
    if (request.rpoison[1]) fail("clean beat read as poisoned");
  endtask

  // A double-bit error in the tag entry of a way whose fill is in flight
  task tag_double_busy();
    line_addr_t line = env.line_in(4, 77, 0);
    lgn_tb_request request;
    int unsigned reads_before = env.mem[4].reads;
    env.mem[4].hold_reads = 1;
    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 12), 9, 0);
    env.port[0].send(request);
    while (env.mem[4].reads == reads_before) env.wait_cycles(1);
    env.wait_cycles(5);

    // The set was empty after the sweep, so the fill went to way 0
    env.flip(lgn_fault_pkg::ram_id(4, lgn_fault_pkg::RAM_TAG, 0), 77, 0);
    env.flip(lgn_fault_pkg::ram_id(4, lgn_fault_pkg::RAM_TAG, 0), 77, 3);
    env.wait_cycles(100);
    env.mem[4].hold_reads = 0;
    while (!request.done) env.wait_cycles(1);
    read(1, line, 0, request);
  endtask

  // Double-bit errors on a valid and an invalid way, then a quota drain
  task tag_double_occupancy();
    bit slverr;
    logic [31:0] value;
    lgn_tb_request request;
    for (int unsigned index = 0; index < 4; index++) install(0, env.line_in(5, 90, index), 1'b0, 3);
    env.flip(lgn_fault_pkg::ram_id(5, lgn_fault_pkg::RAM_TAG, 0), 90, 1 * tag_code_width() + 2);
    env.flip(lgn_fault_pkg::ram_id(5, lgn_fault_pkg::RAM_TAG, 0), 90, 1 * tag_code_width() + 5);
    env.flip(lgn_fault_pkg::ram_id(5, lgn_fault_pkg::RAM_TAG, 0), 90, 9 * tag_code_width() + 2);
    env.flip(lgn_fault_pkg::ram_id(5, lgn_fault_pkg::RAM_TAG, 0), 90, 9 * tag_code_width() + 5);
    env.wait_cycles(2);
    for (int unsigned index = 0; index < 4; index++) read(1, env.line_in(5, 90, index), 3, request);
    for (int unsigned index = 0; index < 4; index++) read(1, env.line_in(5, 90, index), 3, request);
    env.regs.read_counter(5, CNT_OCC, 0, value);
    if (value != 0) fail($sformatf("partition 0 occupancy in slice 5 is %0d, expected 0", value));
    env.regs.read_counter(5, CNT_OCC, 3, value);
    if (value > 4)
      fail($sformatf("partition 3 occupancy in slice 5 is %0d, at most 4 expected", value));
    env.regs.set_quota(3, 1, slverr);
    env.regs.end_interval();
    env.wait_cycles(20000);
    env.regs.read_counter(5, CNT_OCC, 3, value);
    if (value > 1) fail($sformatf("partition 3 occupancy %0d after a drain to quota 1", value));
  endtask
endclass
