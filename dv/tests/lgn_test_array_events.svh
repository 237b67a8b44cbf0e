// Data array error events under bursts of reads: counts, timing and read bandwidth
class lgn_test_array_events extends lgn_test_checked;
  // A record's status word read while a burst runs
  typedef struct {
    longint cycle;  // setup phase of the read
    int unsigned count;
  } sample_t;

  // One planted error
  typedef struct {
    int unsigned beat;
    int unsigned word;
    bit uncorrectable;
  } planted_t;

  // The lines that one burst touches
  typedef struct {
    line_addr_t hits[$];
    int unsigned rounds;  // reads of every hit line
    int unsigned victim_sets[$];  // sets of 16 dirty lines, four evicted from each
    line_addr_t partials[$];  // one partial write each, into word 1 of beat (index % 2)
  } burst_t;

  int unsigned slice;
  planted_t planted[line_addr_t][$];
  sample_t samples[2][$];  // correctable and uncorrectable record of the slice
  bit polling;

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    set_budget(200, 1, 60_000);
    env.wait_ready();
    env.regs.clear_all_records();
    env.regs.irq_clear(32'hF);
    case (variant)
      "data_ue_burst": ue_burst(1'b0);
      "data_ue_beside": ue_burst(1'b1);
      "data_ce_ue_mixed": ce_ue_mixed(1'b0);
      "data_ce_ue_beside": ce_ue_mixed(1'b1);
      default: fail($sformatf("unknown data array event test %s", variant));
    endcase
    read_back_all();
  endtask

  // SETUP
  // Full-line writes into fresh sets. Line k of every set is written only once line k - 1
  // has its ACK, so line k sits in way k (invalid ways are taken lowest first).
  task write_lines(line_addr_t lines[$]);
    line_addr_t by_set[int unsigned][$];
    int unsigned depth = 0;
    foreach (lines[index]) by_set[env.set_of_line(lines[index])].push_back(lines[index]);
    foreach (by_set[set]) if (by_set[set].size() > depth) depth = by_set[set].size();
    for (int unsigned k = 0; k < depth; k++) begin
      lgn_tb_request writes[$];
      foreach (by_set[set]) begin
        lgn_tb_request request;
        if (k >= by_set[set].size()) continue;
        request = lgn_tb_request::make_write(lgn_env::addr_of(by_set[set][k]), 63, 0);
        env.port[writes.size()%NUM_PORTS].send(request);
        writes.push_back(request);
      end
      foreach (writes[index]) expect_response(writes[index], RSP_ACK, "write of a line");
    end
    env.drain();
  endtask

  task write_burst_lines(burst_t burst);
    line_addr_t lines[$];
    lines = burst.hits;
    foreach (burst.victim_sets[index])
      for (int unsigned way = 0; way < NUM_WAYS; way++)
        lines.push_back(env.line_in(slice, burst.victim_sets[index], way));
    foreach (burst.partials[index]) lines.push_back(burst.partials[index]);
    write_lines(lines);
  endtask

  // Memory answers every burst after the same latency and in order, so two bursts of the
  // same traffic take the same cycles unless the block holds something back
  function void steady_memory();
    env.mem[slice].latency_min = 40;
    env.mem[slice].latency_max = 40;
    env.mem[slice].write_latency_min = 10;
    env.mem[slice].write_latency_max = 10;
    env.mem[slice].reorder = 0;
    env.mem[slice].interleave = 0;
  endfunction

  // PLANTING
  // A double-bit flip is two data bits of one word, a single-bit flip one data bit
  function void plant(line_addr_t line, int unsigned beat, int unsigned word, bit uncorrectable,
                      int unsigned seed_bits);
    int unsigned set = env.set_of_line(line);
    int unsigned way = NUM_WAYS;
    planted_t entry;
    for (int unsigned k = 0; k < NUM_WAYS; k++) if (env.line_in(slice, set, k) == line) way = k;
    if (way == NUM_WAYS) begin
      fail($sformatf("line %h is not one of the first lines of its set", line));
      return;
    end
    flip_data(slice, set, way, beat, word, seed_bits % 64);
    if (uncorrectable) begin
      flip_data(slice, set, way, beat, word, (seed_bits + 17) % 64);
      env.model.poison_word(line, beat * 4 + word);
    end
    entry.beat = beat;
    entry.word = word;
    entry.uncorrectable = uncorrectable;
    planted[line].push_back(entry);
  endfunction

  // 0 no event, 1 correctable, 2 uncorrectable
  function int unsigned beat_event(line_addr_t line, int unsigned beat);
    int unsigned kind = 0;
    if (!planted.exists(line)) return 0;
    foreach (planted[line][index]) begin
      if (planted[line][index].beat != beat) continue;
      if (planted[line][index].uncorrectable) kind = 2;
      else if (kind == 0) kind = 1;
    end
    return kind;
  endfunction

  // RECORD POLLING
  // Both status words of the slice are read one after the other for as long as a burst
  // runs
  task poll_records();
    while (polling) begin
      for (int unsigned which = 1; which <= 2; which++) begin
        sample_t sample;
        data_t status;
        sample.cycle = env.cycle + 1;
        env.regs.read_status_word(which, slice, status);
        sample.count = status[15:0];
        samples[which-1].push_back(sample);
      end
    end
  endtask

  // An event reaches its record within 16 cycles of the array read, which comes before a
  // cycle the bench sees: the DATA beat of a read, the ACK of a partial write, the last W
  // beat of a victim. A status read set up 16 cycles after that must count the event.
  function void check_samples(int unsigned which, longint due[$], string what);
    int unsigned last_count = 0;
    int unsigned late = 0;
    int unsigned worst = 0;
    foreach (samples[which-1][index]) begin
      sample_t sample = samples[which-1][index];
      int unsigned wanted = 0;
      foreach (due[position]) if (due[position] + 16 <= sample.cycle) wanted++;
      if (sample.count < wanted) begin
        late++;
        if (wanted - sample.count > worst) worst = wanted - sample.count;
      end
      if (sample.count < last_count)
        fail($sformatf(
             "%s: count fell from %0d to %0d at cycle %0d", what, last_count, sample.count,
             sample.cycle
             ));
      last_count = sample.count;
    end
    if (late != 0)
      fail($sformatf(
           "%s: %0d of %0d status reads counted fewer events than were due 16 cycles earlier, by up to %0d",
           what,
           late,
           samples[which-1].size(),
           worst
           ));
  endfunction

  // BURSTS
  // Every port reads whole hit lines round after round. The evicting reads and partial
  // writes go out spread over the rounds, so victim reads and read-modify-writes meet
  // the hits in the array.
  task run_burst(burst_t burst, string what, output longint hit_cycles,
                 output int unsigned error_reads);
    lgn_tb_request reads[$];
    lgn_tb_request partials[$];
    lgn_tb_request evictors[$];
    longint due[2][$];
    int unsigned totals[2];
    longint first_send;
    longint last_hit;
    int unsigned victims = 0;

    error_reads = 0;
    env.regs.clear_record(1, slice);
    env.regs.clear_record(2, slice);
    samples[0].delete();
    samples[1].delete();
    polling = 1;
    fork
      poll_records();
      begin
        first_send = env.cycle;
        for (int unsigned round = 0; round < burst.rounds; round++) begin
          lgn_tb_request batch[$];
          lgn_tb_request round_evictors[$];
          lgn_tb_request round_partials[$];
          foreach (burst.victim_sets[index]) begin
            for (int unsigned k = 0; k < 4; k++) begin
              if ((index * 4 + k) % burst.rounds != round) continue;
              round_evictors.push_back(lgn_tb_request::make_read(
                                       lgn_env::addr_of(env.line_in(
                                       slice, burst.victim_sets[index], NUM_WAYS + k)), 63, 0));
            end
          end
          foreach (burst.partials[index]) begin
            if (index % burst.rounds != round) continue;
            round_partials.push_back(lgn_tb_request::make_write(
                                     lgn_env::addr_of(burst.partials[index], 32 * (index % 2) + 8),
                                     7, 0));
          end

          // Hits, evicting reads and partial writes taken in turn
          for (int unsigned position = 0; position < burst.hits.size() ||
               position < round_evictors.size() || position < round_partials.size(); position++) begin
            if (position < burst.hits.size()) begin
              lgn_tb_request request = lgn_tb_request::make_read(
                  lgn_env::addr_of(burst.hits[position]), 63, 0);
              reads.push_back(request);
              batch.push_back(request);
            end
            if (position < round_evictors.size()) begin
              evictors.push_back(round_evictors[position]);
              batch.push_back(round_evictors[position]);
            end
            if (position < round_partials.size()) begin
              partials.push_back(round_partials[position]);
              batch.push_back(round_partials[position]);
            end
          end
          foreach (batch[index]) env.port[(index+round)%NUM_PORTS].send(batch[index]);
        end
        last_hit = 0;
        foreach (reads[index]) begin
          expect_response(reads[index], RSP_DATA, {what, ", read hit"});
          if (reads[index].done_cycle > last_hit) last_hit = reads[index].done_cycle;
        end
        hit_cycles = last_hit - first_send;
        foreach (evictors[index]) expect_response(evictors[index], RSP_DATA, {what, ", evicting read"});
        foreach (partials[index]) expect_response(partials[index], RSP_ACK, {what, ", partial write"});
        wait_slice_idle(slice);
        env.wait_cycles(20);
        polling = 0;
      end
    join

    // Events the bench expects, each with the cycle by which its array read happened
    foreach (reads[index]) begin
      for (int unsigned beat = 0; beat < 2; beat++) begin
        int unsigned kind = beat_event(reads[index].line(), beat);
        if (kind == 0) continue;
        due[kind-1].push_back((beat == 0) ? reads[index].first_beat_cycle :
                                  reads[index].done_cycle);
        error_reads++;
      end
    end
    foreach (partials[index]) begin
      int unsigned kind = beat_event(partials[index].line(), partials[index].first_beat());
      if (kind != 0) due[kind-1].push_back(partials[index].done_cycle);
    end
    foreach (burst.victim_sets[index]) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        line_addr_t line = env.line_in(slice, burst.victim_sets[index], way);
        if (env.mem[slice].writes_of(line) == 0) continue;
        victims++;
        memory_matches(line, {what, ", victim"});
        for (int unsigned beat = 0; beat < 2; beat++) begin
          int unsigned kind = beat_event(line, beat);
          if (kind == 0) continue;
          due[kind-1].push_back(env.mem[slice].w_done_cycle[line]);
          error_reads++;
        end
      end
    end
    if (victims != evictors.size())
      fail($sformatf("%s: %0d dirty victims written back for %0d evicting reads", what, victims,
                     evictors.size()));

    for (int unsigned which = 1; which <= 2; which++) begin
      string record = $sformatf("%s, %s record", what, (which == 1) ? "correctable" :
                                "uncorrectable");
      int unsigned count = due[which-1].size();
      check_samples(which, due[which-1], record);
      if (count == 0) env.regs.check_record(which, slice, record, -1, 0);
      else
        env.regs.check_record(which, slice, record, int'((which == 1) ? ERR_DATA_CE : ERR_DATA_UE),
                              int'(count), -1, int'(count > 1));
    end
    lgn_report::info($sformatf(
                     "%s: %0d read hits in %0d cycles, %0d evictions, %0d partial writes, %0d correctable and %0d uncorrectable events, %0d beat reads with an error outside partial writes, %0d and %0d status reads",
                     what,
                     reads.size(),
                     hit_cycles,
                     evictors.size(),
                     partials.size(),
                     due[0].size(),
                     due[1].size(),
                     error_reads,
                     samples[0].size(),
                     samples[1].size()
                     ));
  endtask

  function void compare_cycles(longint clean, longint flipped, string what);
    if (flipped > clean + clean / 100 + 8)
      fail($sformatf(
           "%s: the read hits took %0d cycles with flipped words and %0d without",
           what,
           flipped,
           clean
           ));
  endfunction

  // Each beat read that finds an error may hold its bank one cycle to write the beat back,
  // so from the same start state the burst with errors may end that many cycles later
  function void check_correction_cost(longint clean, longint flipped, int unsigned error_reads);
    lgn_report::info($sformatf(
                     "read hits took %0d cycles with flipped words and %0d without, limit %0d (%0d beat reads with an error)",
                     flipped,
                     clean,
                     clean + error_reads,
                     error_reads
                     ));
    if (flipped > clean + error_reads)
      fail($sformatf(
           "mixed words: the read hits took %0d cycles with flipped words, more than %0d without them and one for each of %0d beat reads with an error",
           flipped,
           clean,
           error_reads
           ));
  endfunction

  function burst_t make_burst(int unsigned hit_set, int unsigned hits_per_set, int unsigned hit_sets,
                              int unsigned rounds, int unsigned victim_set, int unsigned victim_sets,
                              int unsigned partial_set, int unsigned partial_count);
    burst_t burst;
    for (int unsigned set = hit_set; set < hit_set + hit_sets; set++)
      for (int unsigned way = 0; way < hits_per_set; way++)
        burst.hits.push_back(env.line_in(slice, set, way));
    burst.rounds = rounds;
    for (int unsigned set = victim_set; set < victim_set + victim_sets; set++)
      burst.victim_sets.push_back(set);
    for (int unsigned index = 0; index < partial_count; index++)
      burst.partials.push_back(env.line_in(slice, partial_set + index, 0));
    return burst;
  endfunction

  // UNCORRECTABLE WORDS ON ALL FOUR BANKS
  // Sixteen lines over even and odd sets of one slice, each with an uncorrectable word in
  // both beats, read twelve times from every port: the rewritten word stays uncorrectable,
  // so every read of every beat is one event. Beside them, the same reads run with 32
  // evictions of dirty lines and 32 partial writes, all with uncorrectable words, so victim
  // reads and read-modify-writes add their events on every bank. The same burst runs on
  // clean lines first, and the one with errors may take no more cycles.
  task ue_burst(bit beside);
    burst_t clean;
    burst_t flipped;
    longint clean_cycles;
    longint flipped_cycles;
    int unsigned error_reads;

    slice = 3;
    steady_memory();
    clean = make_burst(60, 1, 16, 12, 80, beside ? 8 : 0, 100, beside ? 32 : 0);
    flipped = make_burst(60, 1, 16, 12, 90, beside ? 8 : 0, 140, beside ? 32 : 0);
    flipped.hits.delete();
    write_burst_lines(clean);
    write_burst_lines(flipped);
    flipped.hits = clean.hits;
    run_burst(clean, "clean lines", clean_cycles, error_reads);

    foreach (flipped.hits[index])
      for (int unsigned beat = 0; beat < 2; beat++)
        plant(flipped.hits[index], beat, (index + beat) % 4, 1'b1, 3 + 5 * index + beat);
    foreach (flipped.victim_sets[index]) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        line_addr_t line = env.line_in(slice, flipped.victim_sets[index], way);
        for (int unsigned beat = 0; beat < 2; beat++)
          plant(line, beat, (way + 2 * beat) % 4, 1'b1, 7 * way + 11 * beat + index);
      end
    end
    foreach (flipped.partials[index])
      plant(flipped.partials[index], index % 2, 2 + index % 2, 1'b1, 13 + index);
    env.wait_cycles(2);

    run_burst(flipped, "uncorrectable words", flipped_cycles, error_reads);
    compare_cycles(clean_cycles, flipped_cycles, "uncorrectable words");
  endtask

  // CORRECTABLE AND UNCORRECTABLE WORDS MIXED ON EVERY BANK
  // 192 lines over even and odd sets, two to a set, each read once from every port, or 64
  // such lines beside 48 evictions and 64 partial writes. A beat holds a correctable word, an
  // uncorrectable word or both, in a pattern that puts every case on every bank, and a
  // beat with both logs only the uncorrectable event. A correctable word is corrected in
  // place, so each line is read once. The lines of a victim set share their pattern, so
  // the events of an eviction do not depend on the way chosen. The burst runs on clean
  // lines first, then the design is reset, the same lines are written again in the same
  // order and the words are flipped, so both bursts start from the same state.
  task ce_ue_mixed(bit beside);
    burst_t mixed;
    longint clean_cycles;
    longint mixed_cycles;
    int unsigned clean_errors;
    int unsigned error_reads;

    slice = 5;
    steady_memory();
    mixed = make_burst(100, 2, beside ? 32 : 96, 1, 200, beside ? 12 : 0, 212, beside ? 64 : 0);
    write_burst_lines(mixed);
    run_burst(mixed, "clean lines", clean_cycles, clean_errors);

    env.reset_dut(4);
    env.wait_ready();
    env.regs.clear_all_records();
    write_burst_lines(mixed);

    foreach (mixed.hits[index]) begin
      for (int unsigned beat = 0; beat < 2; beat++) begin
        int unsigned pattern = (index / 2 + beat + index % 2) % 3 + 1;  // 1 CE, 2 UE, 3 both
        if (pattern != 2) plant(mixed.hits[index], beat, (index + 1) % 4, 1'b0, 5 + index);
        if (pattern != 1) plant(mixed.hits[index], beat, (index + 3) % 4, 1'b1, 9 + 3 * index);
      end
    end
    foreach (mixed.victim_sets[index]) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        line_addr_t line = env.line_in(slice, mixed.victim_sets[index], way);
        for (int unsigned beat = 0; beat < 2; beat++) begin
          int unsigned pattern = (index + beat) % 3 + 1;
          if (pattern != 2) plant(line, beat, 0, 1'b0, way + 3 * beat);
          if (pattern != 1) plant(line, beat, 3, 1'b1, 2 * way + beat);
        end
      end
    end
    foreach (mixed.partials[index]) begin
      int unsigned pattern = index / 2 % 3 + 1;
      if (pattern != 2) plant(mixed.partials[index], index % 2, 0, 1'b0, index);
      if (pattern != 1) plant(mixed.partials[index], index % 2, 3, 1'b1, 5 + index);
    end
    env.wait_cycles(2);

    run_burst(mixed, "correctable and uncorrectable words", mixed_cycles, error_reads);
    check_correction_cost(clean_cycles, mixed_cycles, error_reads);
    expect_irq_status(32'h6, 32'h6, "interrupt status after the burst");
  endtask
endclass
