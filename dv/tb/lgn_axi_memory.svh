class lgn_axi_memory;
  typedef logic [lgn_pkg::LINE_ADDR_W-1:0] line_addr_t;

  typedef struct {
    int unsigned id;
    line_addr_t line;
    longint ready_cycle;
    int unsigned beat;
    int unsigned beats;
    logic [1:0] resp;
    bit poison[2];
    logic [lgn_pkg::DATA_W-1:0] data[2];
    bit stray;
    longint valid_cycle;  // AR valid first seen
  } read_burst_t;

  typedef struct {
    int unsigned id;
    line_addr_t line;
    int unsigned beats;
    lgn_pkg::lgn_axi_w_t beat_data[2];
    longint valid_cycle;
  } write_burst_t;

  typedef struct {
    int unsigned id;
    line_addr_t line;
    longint ready_cycle;
    logic [1:0] resp;
    bit stray;
    longint valid_cycle;
  } write_response_t;

  // An event that the slice must log: a stray R beat or B, a failed fill at its last beat
  // and a failed write at its B
  typedef struct {
    longint cycle;
    lgn_pkg::lgn_err_code_e code;
    longint info;
  } error_event_t;

  virtual lgn_axi_if vif;
  int unsigned slice;
  lgn_memory_image image;
  lgn_ref_model model;

  // KNOBS
  int unsigned latency_min = 20;
  int unsigned latency_max = 60;
  int unsigned write_latency_min = 4;
  int unsigned write_latency_max = 20;
  bit reorder = 1'b1;
  bit interleave = 1'b1;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned r_valid_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned rresp_error_percent = 0;
  int unsigned bresp_error_percent = 0;
  int unsigned rpoison_percent = 0;
  int unsigned stray_r_percent = 0;
  int unsigned stray_b_percent = 0;
  int unsigned early_r_percent = 0;
  int unsigned early_b_percent = 0;
  int unsigned extra_beat_percent = 0;
  bit hold_reads;  // a test can freeze R to keep fills in flight
  bit hold_write_responses;  // and B, to keep a write outstanding after its W beats
  int unsigned error_next_reads;  // answer this many next ARs with an error
  int unsigned error_next_writes;  // answer this many next write bursts with an error
  int unsigned release_reads;  // bursts still let through while reads are held
  bit held_fills[line_addr_t];  // R of these lines waits until the test removes the line
  longint response_delays[line_addr_t];  // B of the next write of a line, cycles after its W

  // COUNTERS
  int unsigned reads;
  int unsigned writes;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned read_errors;
  int unsigned write_errors;
  int unsigned strays_r;
  int unsigned strays_b;
  int unsigned max_reads_outstanding;
  longint read_busy_cycles;  // cycles with at least one read outstanding
  longint last_ar_cycle = -1;
  line_addr_t last_ar_line;
  int unsigned last_ar_id;
  line_addr_t last_aw_line;
  int unsigned aw_count[line_addr_t];  // write bursts per line
  longint w_done_cycle[line_addr_t];  // last W beat of the latest write burst, per line
  longint b_done_cycle[line_addr_t];  // B handshake of the latest write burst, per line
  int unsigned ar_count[line_addr_t];  // read bursts per line
  int unsigned stray_r_beats;  // stray R beats taken by the design
  int unsigned stray_b_taken;  // stray B taken by the design
  error_event_t error_events[$];  // since reset, in handshake order

  // STATE
  read_burst_t read_queue[$];
  write_burst_t write_queue[$];
  lgn_pkg::lgn_axi_w_t w_beats[$];
  write_response_t b_queue[$];
  int unsigned reads_open[line_addr_t];
  int unsigned writes_open[line_addr_t];
  bit r_presenting;
  int unsigned r_index;
  bit b_presenting;
  int unsigned b_index;
  bit ar_blocked[64];
  bit aw_blocked[64];
  bit w_held;
  bit in_reset;
  longint cycle;
  bit ar_waiting;
  lgn_pkg::lgn_axi_ax_t ar_previous;
  bit aw_waiting;
  lgn_pkg::lgn_axi_ax_t aw_previous;
  bit w_waiting;
  lgn_pkg::lgn_axi_w_t w_previous;
  longint ar_valid_since;
  longint aw_valid_since;
  longint latency_seen;  // longest AR or AW valid to last R beat or B, the specification's L

  function new(int unsigned slice, virtual lgn_axi_if vif, lgn_memory_image image,
               lgn_ref_model model);
    this.slice = slice;
    this.vif   = vif;
    this.image = image;
    this.model = model;
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.ar_ready = 1'b0;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    vif.r_valid = 1'b0;
    vif.r = '0;
    vif.b_valid = 1'b0;
    vif.b = '0;
  endfunction

  function void reset();
    read_queue.delete();
    write_queue.delete();
    w_beats.delete();
    b_queue.delete();
    reads_open.delete();
    writes_open.delete();
    r_presenting = 0;
    b_presenting = 0;
    foreach (ar_blocked[id]) begin
      ar_blocked[id] = 0;
      aw_blocked[id] = 0;
    end
    w_held = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    aw_count.delete();
    ar_count.delete();
    w_done_cycle.delete();
    b_done_cycle.delete();
    held_fills.delete();
    response_delays.delete();
    error_events.delete();
  endfunction

  function void log_event(lgn_pkg::lgn_err_code_e code, longint info);
    error_event_t entry;
    entry.cycle = cycle;
    entry.code  = code;
    entry.info  = info;
    error_events.push_back(entry);
  endfunction

  static function longint line_info(line_addr_t line);
    return longint'(line) << lgn_pkg::OFFSET_W;
  endfunction

  // L so far, counting transactions still open at their present age
  function longint latency_bound();
    longint bound = latency_seen;
    foreach (read_queue[index])
    if (!read_queue[index].stray && cycle - read_queue[index].valid_cycle > bound)
      bound = cycle - read_queue[index].valid_cycle;
    foreach (write_queue[index])
    if (cycle - write_queue[index].valid_cycle > bound)
      bound = cycle - write_queue[index].valid_cycle;
    foreach (b_queue[index])
    if (!b_queue[index].stray && cycle - b_queue[index].valid_cycle > bound)
      bound = cycle - b_queue[index].valid_cycle;
    if (vif.ar_valid && cycle - ar_valid_since > bound) bound = cycle - ar_valid_since;
    if (vif.aw_valid && cycle - aw_valid_since > bound) bound = cycle - aw_valid_since;
    return bound;
  endfunction

  function int unsigned reads_outstanding();
    int unsigned count = 0;
    foreach (read_queue[index]) if (!read_queue[index].stray) count++;
    return count;
  endfunction

  function bit idle();
    return read_queue.size() == 0 && write_queue.size() == 0 && b_queue.size() == 0 &&
        w_beats.size() == 0;
  endfunction

  function string describe();
    return $sformatf(
        "slice %0d: %0d read bursts, %0d write bursts, %0d W beats waiting, %0d B waiting, W held %0b",
        slice,
        read_queue.size(),
        write_queue.size(),
        w_beats.size(),
        b_queue.size(),
        w_held
    );
  endfunction

  function logic [1:0] error_response();
    return lgn_random::percent(50) ? lgn_pkg::AXI_RESP_SLVERR : lgn_pkg::AXI_RESP_DECERR;
  endfunction

  function bit id_reading(int unsigned id);
    foreach (read_queue[index]) if (read_queue[index].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function bit id_writing(int unsigned id);
    foreach (write_queue[index]) if (write_queue[index].id == id) return 1'b1;
    foreach (b_queue[index]) if (b_queue[index].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function void add_stray_read(int unsigned id, int unsigned beats);
    read_burst_t burst;
    burst.id = id;
    burst.line = '0;
    burst.ready_cycle = cycle;
    burst.beat = 0;
    burst.beats = beats;
    burst.resp = lgn_pkg::AXI_RESP_OKAY;
    burst.poison[0] = 0;
    burst.poison[1] = 0;
    burst.data[0] = {8{lgn_random::value32()}};
    burst.data[1] = {8{lgn_random::value32()}};
    burst.stray = 1'b1;
    ar_blocked[id] = 1'b1;
    read_queue.push_front(burst);
    strays_r++;
  endfunction

  function void add_stray_write_response(int unsigned id, bit hold_w);
    write_response_t response;
    response.id = id;
    response.line = '0;
    response.ready_cycle = cycle;
    response.resp = lgn_pkg::AXI_RESP_OKAY;
    response.stray = 1'b1;
    aw_blocked[id] = 1'b1;
    if (hold_w) w_held = 1'b1;
    b_queue.push_front(response);
    strays_b++;
  endfunction

  // DIRECTED INJECTION
  function int unsigned writes_of(line_addr_t line);
    return aw_count.exists(line) ? aw_count[line] : 0;
  endfunction

  function int unsigned reads_of(line_addr_t line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  // An ID with no read, write or address request of its own at this moment
  function int unsigned quiet_id();
    for (int unsigned id = 63; id > 0; id--) begin
      if (!id_reading(
              id
          ) && !id_writing(
              id
          ) && !ar_blocked[id] && !aw_blocked[id] && !(vif.ar_valid && vif.ar.id == id) &&
              !(vif.aw_valid && vif.aw.id == id))
        return id;
    end
    return 0;
  endfunction

  // A burst of stray R beats with an ID that has nothing outstanding
  function void stray_read(int unsigned id, int unsigned beats);
    add_stray_read(id, beats);
  endfunction

  // A B with an ID whose write has not finished its W beats; W stays held until it is taken
  function bit early_write_response();
    foreach (write_queue[index]) begin
      if (write_queue[index].beats < 2) begin
        add_stray_write_response(write_queue[index].id, 1'b1);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An R beat for the AR on the channel now, before its handshake
  function bit early_read();
    if (!vif.ar_valid || ar_blocked[vif.ar.id]) return 1'b0;
    add_stray_read(vif.ar.id, 1);
    return 1'b1;
  endfunction

  function void stray_write_response(int unsigned id);
    add_stray_write_response(id, 1'b0);
  endfunction

  // INJECTION
  function void inject();
    if (lgn_random::percent(stray_r_percent)) begin
      int unsigned id = lgn_random::range(0, 63);
      if (!id_reading(id) && !ar_blocked[id] && !(vif.ar_valid && vif.ar.id == id))
        add_stray_read(id, lgn_random::range(1, 2));
    end
    if (vif.ar_valid && !ar_blocked[vif.ar.id] && lgn_random::percent(early_r_percent))
      add_stray_read(vif.ar.id, 1);
    if (lgn_random::percent(stray_b_percent)) begin
      int unsigned id = lgn_random::range(0, 63);
      if (!id_writing(id) && !aw_blocked[id] && !(vif.aw_valid && vif.aw.id == id))
        add_stray_write_response(id, 1'b0);
    end
    if (!w_held && write_queue.size() != 0 && lgn_random::percent(early_b_percent)) begin
      foreach (write_queue[index]) begin
        if (write_queue[index].beats < 2) begin
          add_stray_write_response(write_queue[index].id, 1'b1);
          break;
        end
      end
    end
  endfunction

  // CYCLE
  function void drive();
    if (in_reset) begin
      idle_outputs();
      return;
    end
    // Strays are injected only around real traffic, so a drain can see memory go quiet
    if (!r_presenting && !b_presenting && (reads_outstanding() != 0 || write_queue.size() != 0))
      inject();

    vif.ar_ready = lgn_random::percent(ar_ready_percent) && !ar_blocked[vif.ar.id];
    vif.aw_ready = lgn_random::percent(aw_ready_percent) && !aw_blocked[vif.aw.id];
    vif.w_ready  = lgn_random::percent(w_ready_percent) && !w_held;

    if (!r_presenting) choose_read_beat();
    if (r_presenting) begin
      read_burst_t burst = read_queue[r_index];
      vif.r_valid = 1'b1;
      vif.r.id = burst.id[lgn_pkg::AXI_ID_W-1:0];
      vif.r.data = burst.data[burst.beat%2];
      vif.r.resp = burst.resp;
      vif.r.last = burst.beat + 1 == burst.beats;
      vif.r.user = burst.poison[burst.beat%2];
    end else begin
      vif.r_valid = 1'b0;
      vif.r = '0;
    end

    if (!b_presenting) choose_write_response();
    if (b_presenting) begin
      vif.b_valid = 1'b1;
      vif.b.id = b_queue[b_index].id[lgn_pkg::AXI_ID_W-1:0];
      vif.b.resp = b_queue[b_index].resp;
    end else begin
      vif.b_valid = 1'b0;
      vif.b = '0;
    end
  endfunction

  function void choose_read_beat();
    int unsigned candidates[$];
    bit id_seen[64];
    bit held = hold_reads && release_reads == 0;
    if (read_queue.size() == 0) return;
    if (!lgn_random::percent(r_valid_percent)) return;
    foreach (read_queue[index]) begin
      read_burst_t burst = read_queue[index];
      if (id_seen[burst.id]) continue;
      id_seen[burst.id] = 1'b1;
      if (held && burst.beat == 0 && !burst.stray) continue;
      if (burst.beat == 0 && !burst.stray && held_fills.exists(burst.line)) continue;
      if (!interleave && burst.beat != 0) begin
        candidates.delete();
        candidates.push_back(index);
        break;
      end
      if (burst.ready_cycle <= cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    r_index = reorder ? candidates[lgn_random::range(0, candidates.size()-1)] : candidates[0];
    r_presenting = 1'b1;
  endfunction

  function void choose_write_response();
    int unsigned candidates[$];
    if (b_queue.size() == 0 || hold_write_responses || !lgn_random::percent(b_valid_percent))
      return;
    foreach (b_queue[index]) if (b_queue[index].ready_cycle <= cycle) candidates.push_back(index);
    if (candidates.size() == 0) return;
    b_index = reorder ? candidates[lgn_random::range(0, candidates.size()-1)] : candidates[0];
    b_presenting = 1'b1;
  endfunction

  function void check_address(string channel, lgn_pkg::lgn_axi_ax_t ax);
    line_addr_t line = ax.addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W];
    if (ax.len != lgn_pkg::AXI_LEN_LINE || ax.size != lgn_pkg::AXI_SIZE_BEAT ||
        ax.burst != lgn_pkg::AXI_BURST_INCR || ax.addr[5:0] != 0)
      lgn_report::fail($sformatf(
                       "slice %0d %s id %0d addr %h: len %0d size %0d burst %0d",
                       slice,
                       channel,
                       ax.id,
                       ax.addr,
                       ax.len,
                       ax.size,
                       ax.burst
                       ));
    if (int'(lgn_pkg::slice_of_line(line)) != slice)
      lgn_report::fail($sformatf(
                       "slice %0d %s of line %h, which hashes to slice %0d",
                       slice,
                       channel,
                       line,
                       lgn_pkg::slice_of_line(
                           line
                       )
                       ));
    if (writes_open.exists(line) && writes_open[line] != 0)
      lgn_report::fail(
          $sformatf(
          "slice %0d %s of line %h while a write of it is outstanding", slice, channel, line));
    if (reads_open.exists(line) && reads_open[line] != 0)
      lgn_report::fail(
          $sformatf(
          "slice %0d %s of line %h while a read of it is outstanding", slice, channel, line));
  endfunction

  function void check_stable();
    if (ar_waiting && (!vif.ar_valid || vif.ar != ar_previous))
      lgn_report::fail($sformatf("slice %0d: AR dropped or changed before ready", slice));
    if (aw_waiting && (!vif.aw_valid || vif.aw != aw_previous))
      lgn_report::fail($sformatf("slice %0d: AW dropped or changed before ready", slice));
    if (w_waiting && (!vif.w_valid || vif.w != w_previous))
      lgn_report::fail($sformatf("slice %0d: W dropped or changed before ready", slice));
    if (vif.ar_valid && !ar_waiting) ar_valid_since = cycle;
    if (vif.aw_valid && !aw_waiting) aw_valid_since = cycle;
    ar_waiting  = vif.ar_valid && !vif.ar_ready;
    ar_previous = vif.ar;
    aw_waiting  = vif.aw_valid && !vif.aw_ready;
    aw_previous = vif.aw;
    w_waiting   = vif.w_valid && !vif.w_ready;
    w_previous  = vif.w;
  endfunction

  function void sample ();
    if (in_reset) return;
    check_stable();
    if (reads_outstanding() != 0) read_busy_cycles++;
    if (vif.ar_valid && vif.ar_ready) take_read_address(vif.ar);
    if (vif.aw_valid && vif.aw_ready) take_write_address(vif.aw);
    if (vif.w_valid && vif.w_ready) take_write_beat(vif.w);
    if (r_presenting && vif.r_ready) read_beat_taken();
    if (b_presenting && vif.b_ready) write_response_taken();
  endfunction

  function void take_read_address(lgn_pkg::lgn_axi_ax_t ax);
    read_burst_t burst;
    line_addr_t  line = ax.addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W];
    check_address("AR", ax);
    if (id_reading(ax.id))
      lgn_report::fail($sformatf(
                       "slice %0d: AR id %0d while that id has a read outstanding", slice, ax.id));
    burst.id = ax.id;
    burst.line = line;
    burst.valid_cycle = ar_valid_since;
    burst.ready_cycle = cycle + lgn_random::range(latency_min, latency_max);
    burst.beat = 0;
    burst.beats = 2;
    burst.stray = 0;
    burst.resp = lgn_random::percent(rresp_error_percent) ? error_response() :
        lgn_pkg::AXI_RESP_OKAY;
    if (error_next_reads != 0) begin
      error_next_reads--;
      burst.resp = error_response();
    end
    if (burst.resp != lgn_pkg::AXI_RESP_OKAY) begin
      read_errors++;
      model.note_memory_event(line);
    end
    for (int beat = 0; beat < 2; beat++) begin
      if (lgn_random::percent(rpoison_percent)) image.poison_beat(line, beat, 1'b1);
      burst.data[beat]   = image.beat_data(line, beat);
      burst.poison[beat] = image.beat_poisoned(line, beat);
      if (burst.poison[beat]) model.poison_from_memory(line, beat);
    end
    read_queue.push_back(burst);
    lgn_report::trace(
        line, $sformatf(
        "AR id %0d, resp %0d, RUSER %0b%0b", ax.id, burst.resp, burst.poison[1], burst.poison[0]));
    if (!reads_open.exists(line)) reads_open[line] = 0;
    reads_open[line]++;
    reads++;
    if (!ar_count.exists(line)) ar_count[line] = 0;
    ar_count[line]++;
    last_ar_cycle = cycle;
    last_ar_line  = line;
    last_ar_id    = ax.id;
    if (reads_outstanding() > max_reads_outstanding) max_reads_outstanding = reads_outstanding();
    model.observe_ar(line);
  endfunction

  function void read_beat_taken();
    read_burst_t burst = read_queue[r_index];
    r_presenting = 0;
    burst.beat++;
    if (!burst.stray) read_beats++;
    else begin
      stray_r_beats++;
      log_event(lgn_pkg::ERR_AXI_STRAY_R, longint'(burst.id));
    end
    if (burst.beat < burst.beats) begin
      read_queue[r_index] = burst;
      return;
    end
    read_queue.delete(r_index);
    if (burst.stray) begin
      ar_blocked[burst.id] = 0;
      return;
    end
    reads_open[burst.line]--;
    if (burst.resp == lgn_pkg::AXI_RESP_SLVERR || burst.resp == lgn_pkg::AXI_RESP_DECERR)
      log_event(lgn_pkg::ERR_AXI_RRESP, line_info(burst.line));
    if (hold_reads && release_reads != 0) release_reads--;
    if (cycle - burst.valid_cycle > latency_seen) latency_seen = cycle - burst.valid_cycle;
    if (lgn_random::percent(extra_beat_percent)) add_stray_read(burst.id, 1);
  endfunction

  function void take_write_address(lgn_pkg::lgn_axi_ax_t ax);
    write_burst_t burst;
    line_addr_t   line = ax.addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W];
    check_address("AW", ax);
    burst.id = ax.id;
    burst.line = line;
    burst.beats = 0;
    burst.valid_cycle = aw_valid_since;
    write_queue.push_back(burst);
    if (!writes_open.exists(line)) writes_open[line] = 0;
    writes_open[line]++;
    if (!model.writes_open.exists(line)) model.writes_open[line] = 0;
    model.writes_open[line]++;
    writes++;
    if (!aw_count.exists(line)) aw_count[line] = 0;
    aw_count[line]++;
    last_aw_line = line;
    model.observe_aw(line);
    match_write_beats();
  endfunction

  function void take_write_beat(lgn_pkg::lgn_axi_w_t beat);
    w_beats.push_back(beat);
    write_beats++;
    match_write_beats();
  endfunction

  // W beats follow the order of their AW handshakes
  function void match_write_beats();
    while (w_beats.size() != 0) begin
      int found = -1;
      foreach (write_queue[index]) begin
        if (write_queue[index].beats < 2) begin
          found = index;
          break;
        end
      end
      if (found < 0) return;
      write_queue[found].beat_data[write_queue[found].beats] = w_beats.pop_front();
      write_queue[found].beats++;
      if (write_queue[found].beats == 2) complete_write(found);
    end
  endfunction

  function void complete_write(int unsigned index);
    write_burst_t burst = write_queue[index];
    write_response_t response;
    if (burst.beat_data[0].last || !burst.beat_data[1].last)
      lgn_report::fail($sformatf(
                       "slice %0d: W last flags %0b %0b for line %h",
                       slice,
                       burst.beat_data[0].last,
                       burst.beat_data[1].last,
                       burst.line
                       ));
    write_queue.delete(index);
    lgn_report::trace(burst.line, $sformatf(
                      "write id %0d, strobes %h %h, WUSER %0b%0b",
                      burst.id,
                      burst.beat_data[1].strb,
                      burst.beat_data[0].strb,
                      burst.beat_data[1].user,
                      burst.beat_data[0].user
                      ));
    response.id = burst.id;
    response.line = burst.line;
    response.valid_cycle = burst.valid_cycle;
    w_done_cycle[burst.line] = cycle;
    response.ready_cycle = cycle + lgn_random::range(write_latency_min, write_latency_max);
    if (response_delays.exists(burst.line)) begin
      response.ready_cycle = cycle + response_delays[burst.line];
      response_delays.delete(burst.line);
    end
    response.resp = lgn_random::percent(bresp_error_percent) ? error_response() :
        lgn_pkg::AXI_RESP_OKAY;
    if (error_next_writes != 0) begin
      error_next_writes--;
      response.resp = error_response();
    end

    // A write answered with an error leaves memory as it was
    if (response.resp == lgn_pkg::AXI_RESP_OKAY) begin
      for (int beat = 0; beat < 2; beat++)
      image.write_beat(burst.line, beat, burst.beat_data[beat].data, burst.beat_data[beat].strb,
                       burst.beat_data[beat].user);
    end else begin
      write_errors++;
      model.write_lost(burst.line);
    end
    response.stray = 0;
    b_queue.push_back(response);
  endfunction

  function void write_response_taken();
    write_response_t response = b_queue[b_index];
    b_presenting = 0;
    b_queue.delete(b_index);
    if (response.stray) begin
      log_event(lgn_pkg::ERR_AXI_STRAY_B, longint'(response.id));
      stray_b_taken++;
      aw_blocked[response.id] = 0;
      w_held = 0;
      return;
    end
    writes_open[response.line]--;
    b_done_cycle[response.line] = cycle;
    lgn_report::trace(response.line, $sformatf("B id %0d taken, resp %0d", response.id, response.resp));
    if (response.resp[1]) begin
      log_event(lgn_pkg::ERR_AXI_BRESP, line_info(response.line));
      model.write_lost_seen(response.line);
    end
    if (cycle - response.valid_cycle > latency_seen) latency_seen = cycle - response.valid_cycle;
    if (model.writes_open.exists(response.line) && model.writes_open[response.line] != 0)
      model.writes_open[response.line]--;
  endfunction
endclass
