// Walks and drains that meet a way held by an allocation in flight
class lgn_test_busy_ways extends lgn_test_checked;
  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    case (variant)
      "maint_part_busy_way": set_budget(80, 4, 3 * env.sets * NUM_WAYS + 4000);
      "drain_busy_way": set_budget(60, 2, 4000);
      default: set_budget(40, 0, 1000);
    endcase
    env.wait_ready();
    env.regs.clear_all_records();
    case (variant)
      "maint_part_busy_way": maint_part_busy_way();
      "drain_busy_way": drain_busy_way();
      default: fail($sformatf("unknown busy way test %s", variant));
    endcase
    env.flush_at_end = 1;
  endtask

  // Holds the fill of a partial-write miss by PART to LINE, which keeps its way busy
  task start_held_miss(line_addr_t line, int unsigned port, int unsigned part,
                       output lgn_tb_request request);
    int unsigned slice = slice_of_line(line);
    int unsigned reads_before = env.mem[slice].reads;
    env.mem[slice].hold_reads = 1;
    request = lgn_tb_request::make_write(lgn_env::addr_of(line, 20), 11, part);
    env.port[port].send(request);
    for (int unsigned wait_count = 0; env.mem[slice].reads == reads_before; wait_count++) begin
      if (wait_count == 4000) begin
        fail($sformatf("miss to line %h sent no read within %0d cycles", line, wait_count));
        break;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(5);
  endtask

  // WALK BY PARTITION
  // A clean and then an invalidate by partition 3 start while a partial-write miss of
  // partition 3 holds a way in slice 2. The command may not report done before that
  // allocation ends, and the walk returns to the way, so the line written by the miss is
  // handled too. Lines of partition 2 are left alone.
  task partition_walk(lgn_mt_op_e op, int unsigned set, ref line_addr_t mine[$],
                      ref line_addr_t other[$]);
    int unsigned slice = 2;
    line_addr_t busy_line = env.line_in(slice, set, 0);
    lgn_tb_request holder;
    data_t status;
    bit slverr;
    bit done;
    string what = (op == MT_OP_CLEAN) ? "clean by partition" : "invalidate by partition";

    start_held_miss(busy_line, 1, 3, holder);
    env.regs.start_maintenance(op, MT_SCOPE_PART, 3, '0, slverr);
    if (slverr) fail($sformatf("%s refused", what));

    // The rest of the walk has time to finish while the way stays busy
    for (int unsigned poll = 0; poll < 6; poll++) begin
      env.wait_cycles(env.sets * NUM_WAYS / 4);
      env.regs.read_checked(REG_MAINT_STATUS, status);
      if (!status[0] || status[1]) begin
        fail($sformatf("%s: MAINT_STATUS %h while a way of the partition is busy", what, status));
        break;
      end
    end
    env.mem[slice].hold_reads = 0;
    expect_response(holder, RSP_ACK, $sformatf("%s, partial write that held the way", what));
    env.regs.wait_maintenance(env.regs.maint_limit(), done);

    mine.push_back(busy_line);
    foreach (mine[index]) memory_matches(mine[index], $sformatf("%s, line of partition 3", what));
    expect_writes(busy_line, 1, $sformatf("%s, line installed after the walk met its way", what));
    foreach (other[index]) expect_writes(other[index], 0, $sformatf("%s, line of partition 2", what));
  endtask

  task maint_part_busy_way();
    line_addr_t mine[$];
    line_addr_t other[$];
    lgn_tb_request request;

    // Dirty lines of partition 3 in the slice of the busy way and in another one, and
    // of partition 2 beside them
    for (int unsigned set = 3; set < 6; set++) begin
      fill_set(0, 2, set, 2, 3, 1'b1);
      fill_set(0, 6, set, 1, 3, 1'b1);
      fill_set(0, 2, set, 1, 2, 1'b1, 2);
      mine.push_back(env.line_in(2, set, 0));
      mine.push_back(env.line_in(2, set, 1));
      mine.push_back(env.line_in(6, set, 0));
      other.push_back(env.line_in(2, set, 2));
    end

    partition_walk(MT_OP_CLEAN, 9, mine, other);
    foreach (mine[index]) read_expect(index % NUM_PORTS, mine[index], 1'b1, "line after the clean", 3);
    expect_counter(2, CNT_OCC, 3, 7, "partition 3 occupancy after the clean");

    // Write the lines again, so the invalidate has dirty lines to write back
    foreach (mine[index]) write(index % NUM_PORTS, mine[index], 3, request);
    env.drain();
    partition_walk(MT_OP_INVAL, 11, mine, other);
    foreach (mine[index])
      read_expect(index % NUM_PORTS, mine[index], 1'b0, "line after the invalidate", 3);
    foreach (other[index])
      read_expect(index % NUM_PORTS, other[index], 1'b1, "partition 2 line after the invalidate", 2);
  endtask

  // QUOTA DRAIN
  // Partition 7 holds six dirty lines in slice 4 and a partial-write miss of it holds way 0
  // of set 1, below them. Quota 0 then makes the drain meet the busy way first. Once the
  // fill is let through, every line of the partition, the busy one included, is evicted
  // and written back, and the drain ends at its quota without an over-quota event.
  task drain_busy_way();
    int unsigned slice = 4;
    line_addr_t lines[$];
    line_addr_t busy_line = env.line_in(slice, 1, 0);
    lgn_tb_request holder;
    data_t value;
    bit slverr;
    longint start;

    for (int unsigned set = 20; set < 23; set++) begin
      fill_set(0, slice, set, 2, 7, 1'b1);
      lines.push_back(env.line_in(slice, set, 0));
      lines.push_back(env.line_in(slice, set, 1));
    end
    fill_set(0, slice, 21, 1, 6, 1'b1, 2);
    start_held_miss(busy_line, 2, 7, holder);

    env.regs.set_quota(7, 0, slverr);
    if (slverr) fail("quota 0 refused");
    env.regs.end_interval();
    env.wait_cycles(1000);
    env.mem[slice].hold_reads = 0;
    expect_response(holder, RSP_ACK, "partial write that held the way");

    start = env.cycle;
    do begin
      read_counter(slice, CNT_OCC, 7, value);
      if (env.cycle - start > env.regs.maint_limit()) begin
        fail($sformatf("drain to quota 0 left occupancy %0d", value));
        break;
      end
    end while (value != 0);
    env.drain();
    settle();
    expect_counter(slice, CNT_OCC, 7, 0, "occupancy after the drain");
    expect_counter(slice, CNT_OCC, 6, 1, "occupancy of the partition beside it");
    env.regs.check_record(2, slice, "uncorrectable record after a drain that reached its quota",
                          -1, 0);
    lines.push_back(busy_line);
    foreach (lines[index]) begin
      memory_matches(lines[index], "line of the drained partition");
      expect_writes(lines[index], 1, "line of the drained partition");
    end
    expect_writes(env.line_in(slice, 21, 2), 0, "line of the partition beside it");
    foreach (lines[index]) read_expect(index % NUM_PORTS, lines[index], 1'b0, "drained line", 7);
    read_expect(3, env.line_in(slice, 21, 2), 1'b1, "line of the partition beside it", 6);
  endtask
endclass
