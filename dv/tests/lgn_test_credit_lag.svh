// Directed cases of the lagged grant decision found by the retry-and-credit model
class lgn_test_credit_lag extends lgn_test_credit;
  localparam int unsigned GRANT_WINDOW = 200;  // cycles a freed tracker waits for its grant
  localparam int unsigned RACE_OFFSETS = 32;  // WRITE send times tried after a released fill

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    env.wait_ready();
    case (variant)
      "walk":  walk();
      "write": write_race();
      default: fail($sformatf("unknown credit lag variant %s", variant));
    endcase
  endtask

  // A clean walk that waits for trackers must not take every tracker that frees while a
  // READ credit is owed. Port 2 holds every READ tracker of slice 0 behind held fills, so
  // the walk runs on the maintenance reserve and each released fill frees a tracker that
  // both the walk and the owed READ may take.
  task walk();
    lgn_tb_request owed_read;
    bit slverr;
    bit done;
    lgn_reg_helper::data_t status;
    longint first_release = -1;
    longint start;
    int unsigned released = 0;
    fill_slice_zero(58, 0);
    owed_read = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 500, 0)), 63, 0);
    env.port[0].send(owed_read);
    env.wait_cycles(50);
    if (owed_read.retries == 0) fail("READ to a full slice was not retried");

    env.regs.start_maintenance(MT_OP_CLEAN, MT_SCOPE_ALL, 0, '0, slverr);
    if (slverr) fail("clean command refused");
    env.wait_cycles(100);

    // FREED TRACKERS
    while (env.port[0].grants == 0 && released < 4) begin
      env.regs.read_checked(REG_MAINT_STATUS, status);
      if (!status[0]) begin
        fail("case not reached: the walk ended before the fills were released");
        break;
      end
      if (first_release < 0) first_release = env.cycle;
      release_one_fill(0);
      released++;
      start = env.cycle;
      while (env.port[0].grants == 0 && env.cycle - start < GRANT_WINDOW) env.wait_cycles(1);
    end
    if (env.port[0].grants == 0)
      fail($sformatf(
           "the owed READ got no grant in %0d cycles after %0d freed trackers while the walk ran",
           env.cycle - first_release,
           released
           ));
    else if (released > 2)
      fail($sformatf(
           "the owed READ was granted after %0d freed trackers, expected 2 at most", released));
    else
      lgn_report::info($sformatf(
                       "owed READ granted %0d cycles after the first of %0d freed trackers",
                       env.port[0].last_grant_cycle - first_release,
                       released
                       ));
    env.regs.read_checked(REG_MAINT_STATUS, status);
    if (!status[0]) fail("case not reached: the walk ended before the grant");

    // WIND DOWN
    release_all();
    env.regs.wait_maintenance(env.regs.maint_limit(), done);
    if (owed_read.rtype != RSP_DATA) fail("the retried READ did not end in DATA");
  endtask

  // A WRITE of another port must not take the tracker that frees for an owed READ. The
  // slice holds 58 READs and 4 partial WRITEs behind held fills, so only the maintenance
  // reserve is left. Each round starts from reset, releases one READ fill and sends one
  // full-line WRITE a given number of cycles after that fill's last R beat. Grants come
  // before admission, so the WRITE must be retried at every offset. The offsets must
  // place the WRITE both before and after the READ's grant, or the race was missed.
  task write_race();
    int unsigned overtaken = 0;
    longint earliest = 0;  // WRITE acceptance against the READ's grant, over the rounds
    longint latest = 0;
    for (int unsigned offset = 0; offset < RACE_OFFSETS; offset++) begin
      lgn_tb_request owed_read;
      lgn_tb_request write;
      longint start;
      int unsigned first_filler;
      int unsigned reads_done = 0;
      int unsigned grants_before;
      if (offset != 0) begin
        env.reset_dut(4);
        env.wait_ready();
      end
      first_filler = fillers.size();
      env.mem[0].reorder = 0;
      fill_slice_zero(58, 4);
      owed_read = lgn_tb_request::make_read(lgn_env::addr_of(env.line_in(0, 500, 0)), 63, 0);
      env.port[0].send(owed_read);
      env.wait_cycles(50);
      if (owed_read.retries == 0) begin
        fail("case not reached: the READ to a full slice was not retried");
        break;
      end

      // RACE
      grants_before = env.port[0].grants;
      env.mem[0].release_reads = 1;
      start = env.cycle;
      while (env.mem[0].release_reads != 0 && env.cycle - start < 1000) env.wait_cycles(1);
      if (env.mem[0].release_reads != 0) fail("a released fill did not complete");
      env.wait_cycles(offset);
      write = lgn_tb_request::make_write(lgn_env::addr_of(env.line_in(0, 450, 0)), 63, 1);
      env.port[1].send(write);
      env.wait_cycles(200);
      for (int unsigned index = first_filler; index < first_filler + 58; index++) begin
        if (fillers[index].done) reads_done++;
      end
      if (reads_done != 1) begin
        fail($sformatf("case not reached: %0d READ fills completed, expected 1", reads_done));
        break;
      end
      if (write.accept_cycle >= 0 && env.port[0].grants != grants_before) begin
        longint lead = write.accept_cycle - env.port[0].last_grant_cycle;
        if (lead < earliest) earliest = lead;
        if (lead > latest) latest = lead;
      end
      if (write.accept_cycle < 0) begin
        fail($sformatf("the WRITE sent at offset %0d was not accepted", offset));
      end else if (write.retries == 0) begin
        overtaken++;
        lgn_report::info($sformatf(
                         "WRITE sent %0d cycles after the last R beat admitted, owed READ grants %0d",
                         offset,
                         env.port[0].grants
                         ));
      end
    end
    lgn_report::info(
        $sformatf("WRITEs accepted from %0d to %0d cycles after the READ's grant", earliest, latest
        ));
    if (earliest >= 0 || latest <= 0)
      fail("case not reached: the WRITEs did not come both before and after the READ's grant");
    if (overtaken != 0)
      fail($sformatf(
           "a WRITE took the tracker freed for the owed READ at %0d of %0d offsets",
           overtaken,
           RACE_OFFSETS
           ));

    // WIND DOWN
    env.mem[0].hold_reads = 0;
    env.wait_ports_idle();
  endtask
endclass
