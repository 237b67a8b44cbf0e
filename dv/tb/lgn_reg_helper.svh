class lgn_reg_helper;
  typedef logic [lgn_pkg::APB_ADDR_W-1:0] addr_t;
  typedef logic [lgn_pkg::APB_DATA_W-1:0] data_t;

  lgn_apb_driver apb;
  lgn_ref_model model;
  lgn_pkg::lgn_part_cfg_t pending;  // what the bench has written
  lgn_pkg::lgn_part_cfg_t applied;  // pending at the last CMD.END_INTERVAL
  int unsigned changes;  // configuration writes and maintenance commands since reset

  function new(lgn_apb_driver apb, lgn_ref_model model);
    this.apb   = apb;
    this.model = model;
    reset();
  endfunction

  function void reset();
    pending.aging_miss = 1'b0;
    pending.interval_log2 = lgn_pkg::INTERVAL_LOG2_RESET;
    for (int part = 0; part < lgn_pkg::NUM_PARTS; part++) begin
      pending.way_mask[part] = '1;
      pending.quota[part] = '1;
      pending.stash_en[part] = 1'b0;
    end
    applied = pending;
    changes = 0;
  endfunction

  static function addr_t part_register(int unsigned part, addr_t field);
    return lgn_pkg::REG_PART_BASE + addr_t'(part) * lgn_pkg::REG_PART_STRIDE + field;
  endfunction

  task write(addr_t addr, data_t data, output bit slverr);
    apb.write(addr, data, slverr);
  endtask

  task read(addr_t addr, output data_t data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  task write_checked(addr_t addr, data_t data);
    bit slverr;
    apb.write(addr, data, slverr);
    if (slverr) lgn_report::fail($sformatf("APB write %h = %h: PSLVERR", addr, data));
  endtask

  task read_checked(addr_t addr, output data_t data);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr) lgn_report::fail($sformatf("APB read %h: PSLVERR", addr));
  endtask

  // PENDING CONFIGURATION
  task set_control(bit aging_miss, int unsigned interval_log2, output bit slverr);
    data_t value = data_t'(aging_miss) | (data_t'(interval_log2) << 8);
    apb.write(lgn_pkg::REG_CTRL, value, slverr);
    if (!slverr) begin
      pending.aging_miss = aging_miss;
      changes++;
      pending.interval_log2 = interval_log2[lgn_pkg::INTERVAL_LOG2_W-1:0];
      model_config();
    end
  endtask

  task set_way_mask(int unsigned part, logic [15:0] mask, output bit slverr);
    apb.write(part_register(part, lgn_pkg::REG_PART_WAYMASK), data_t'(mask), slverr);
    if (!slverr) begin
      pending.way_mask[part] = mask;
      changes++;
      model_config();
    end
  endtask

  task set_quota(int unsigned part, data_t lines, output bit slverr);
    apb.write(part_register(part, lgn_pkg::REG_PART_QUOTA), lines, slverr);
    if (!slverr) begin
      pending.quota[part] = (lines > 32'hFFFF) ? 16'hFFFF : lines[15:0];
      changes++;
      model_config();
    end
  endtask

  task set_stash_enable(int unsigned part, bit enable);
    write_checked(part_register(part, lgn_pkg::REG_PART_STASH), data_t'(enable));
    pending.stash_en[part] = enable;
    changes++;
    model_config();
  endtask

  task end_interval();
    write_checked(lgn_pkg::REG_CMD, 32'h1);
    applied = pending;
`ifdef LGN_REPL_MODEL
    foreach (model.repl[slice]) model.repl[slice].end_interval();
`endif
  endtask

  function void model_config();
`ifdef LGN_REPL_MODEL
    foreach (model.repl[slice]) model.repl[slice].write_pending(pending);
`endif
  endfunction

  // MAINTENANCE
  longint maint_done_cycle;  // cycle of the last MAINT_STATUS read that showed done

  static function data_t maint_command(lgn_pkg::lgn_mt_op_e op, lgn_pkg::lgn_mt_scope_e scope,
                                       int unsigned part);
    return data_t'(op) | (data_t'(scope) << 4) | (data_t'(part[3:0]) << 8);
  endfunction

  // Cycles a command may take. The specification gives no bound, so the bench allows two
  // cycles per way step and four more for the two W beats of a possible write-back of
  // every way, plus a write-back and a fill for each of the 64 trackers.
  function longint maint_limit();
    longint latency = (lgn_report::latency_bound < 200) ? 200 : lgn_report::latency_bound;
    return longint'(model.sets) * lgn_pkg::NUM_WAYS * 6 + 64 * (2 * latency + 128);
  endfunction

  task start_maintenance(lgn_pkg::lgn_mt_op_e op, lgn_pkg::lgn_mt_scope_e scope, int unsigned part,
                         logic [lgn_pkg::ADDR_W-1:0] addr, output bit slverr);
    if (scope == lgn_pkg::MT_SCOPE_ADDR) begin
      write_checked(lgn_pkg::REG_MAINT_ADDR_LO, addr[31:0]);
      write_checked(lgn_pkg::REG_MAINT_ADDR_HI, data_t'(addr[51:32]));
    end
    apb.write(lgn_pkg::REG_MAINT_CMD, maint_command(op, scope, part), slverr);
    changes++;
  endtask

  task wait_maintenance(longint limit, output bit done);
    data_t  status;
    longint start = lgn_report::cycle;
    done = 0;
    do begin
      read_checked(lgn_pkg::REG_MAINT_STATUS, status);
      lgn_report::maint_polls++;
      // Every later step of a test waits on the command, so the test ends here
      if (lgn_report::cycle - start > limit) begin
        lgn_report::fail_and_finish($sformatf(
                                    "maintenance command not done within %0d cycles", limit));
        forever read_checked(lgn_pkg::REG_MAINT_STATUS, status);
      end
    end while (status[0] || !status[1]);
    maint_done_cycle = lgn_report::cycle;
    done = 1'b1;
  endtask

  task maintenance(lgn_pkg::lgn_mt_op_e op, lgn_pkg::lgn_mt_scope_e scope, int unsigned part,
                   logic [lgn_pkg::ADDR_W-1:0] addr, longint limit, output bit slverr);
    bit done;
    start_maintenance(op, scope, part, addr, slverr);
    if (slverr) return;
    wait_maintenance(limit, done);
  endtask

  task flush_all(bit invalidate = 1'b0);
    bit slverr;
    maintenance(invalidate ? lgn_pkg::MT_OP_INVAL : lgn_pkg::MT_OP_CLEAN, lgn_pkg::MT_SCOPE_ALL, 0,
                '0, maint_limit(), slverr);
    if (slverr) lgn_report::fail("flush command refused");
  endtask

  task set_scrub(int unsigned period);
    write_checked(lgn_pkg::REG_SCRUB, data_t'(period[15:0]));
  endtask

  // COUNTERS AND RECORDS
  task read_counter(int unsigned slice, lgn_pkg::lgn_cnt_kind_e kind, int unsigned part,
                    output data_t value);
    write_checked(lgn_pkg::REG_CNT_SEL,
                  data_t'(slice[2:0]) | (data_t'(part[3:0]) << 8) | (data_t'(kind) << 16));
    read_checked(lgn_pkg::REG_CNT_DATA, value);
  endtask

  // which: 0 request record, 1 correctable of slice, 2 uncorrectable of slice
  static function addr_t record_base(int unsigned which, int unsigned slice);
    if (which == 0) return lgn_pkg::REG_ERR_REQ_BASE;
    return lgn_pkg::REG_ERR_SLICE_BASE + addr_t'(slice) * lgn_pkg::REG_ERR_SLICE_STRIDE +
        ((which == 2) ? addr_t'(12'h010) : addr_t'(12'h000));
  endfunction

  task read_record(int unsigned which, int unsigned slice, output bit valid,
                   output lgn_pkg::lgn_err_code_e code, output int unsigned count,
                   output logic [51:0] info);
    data_t status;
    data_t low;
    data_t high;
    addr_t base = record_base(which, slice);
    read_checked(base, status);
    read_checked(base + 4, low);
    read_checked(base + 8, high);
    valid = status[31];
    code  = lgn_pkg::lgn_err_code_e'(status[28:24]);
    count = status[15:0];
    info  = {high[19:0], low};
  endtask

  task clear_record(int unsigned which, int unsigned slice);
    write_checked(record_base(which, slice), 32'h8000_0000);
  endtask

  // Read a record and compare every field that the caller gives; a negative value skips it
  task check_record(int unsigned which, int unsigned slice, string what, int code = -1,
                    int count = -1, longint info = -1, int overflow = -1, int info_slice = -1);
    data_t status;
    data_t low;
    data_t high;
    addr_t base = record_base(which, slice);
    read_checked(base, status);
    read_checked(base + 4, low);
    read_checked(base + 8, high);
    if (count == 0) begin
      if (status != 0 || low != 0 || high != 0)
        lgn_report::fail(
            $sformatf("%s: record should be empty, status %h info %h_%h", what, status, high, low));
      return;
    end
    if (!status[31]) begin
      lgn_report::fail($sformatf("%s: record not valid, status %h", what, status));
      return;
    end
    if (code >= 0 && int'(status[28:24]) != code)
      lgn_report::fail($sformatf("%s: code %0d, expected %0d", what, status[28:24], code));
    if (count >= 0 && int'(status[15:0]) != count)
      lgn_report::fail($sformatf("%s: count %0d, expected %0d", what, status[15:0], count));
    if (overflow >= 0 && int'(status[30]) != overflow)
      lgn_report::fail($sformatf("%s: overflow %0b, expected %0b", what, status[30], overflow));
    if (info >= 0 && {high[19:0], low} != 52'(info))
      lgn_report::fail($sformatf("%s: info %h, expected %h", what, {high[19:0], low}, 52'(info)));
    if (info_slice >= 0 && int'(high[26:24]) != info_slice)
      lgn_report::fail($sformatf("%s: slice %0d, expected %0d", what, high[26:24], info_slice));
  endtask

  task read_status_word(int unsigned which, int unsigned slice, output data_t status);
    read_checked(record_base(which, slice), status);
  endtask

  task clear_all_records();
    clear_record(0, 0);
    for (int unsigned slice = 0; slice < lgn_pkg::NUM_SLICES; slice++) begin
      clear_record(1, slice);
      clear_record(2, slice);
    end
  endtask

  // INTERRUPTS
  task irq_status(output data_t value);
    read_checked(lgn_pkg::REG_IRQ_STATUS, value);
  endtask

  task irq_clear(data_t bits);
    write_checked(lgn_pkg::REG_IRQ_STATUS, bits);
  endtask

  task irq_enable(data_t bits);
    write_checked(lgn_pkg::REG_IRQ_ENABLE, bits);
  endtask
endclass
