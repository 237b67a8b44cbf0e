class lgn_requester;
  virtual lgn_port_if vif;
  lgn_ref_model model;
  int unsigned index;

  // KNOBS
  int unsigned request_gap_percent = 0;
  int unsigned response_ready_percent = 100;
  int unsigned max_outstanding = 32;
  bit hold_while_owed = 1'b1;
  bit ignore_grants;  // a faulty port: drops retried requests and never uses its grants

  // COUNTERS
  int unsigned sent;
  int unsigned accepted;
  int unsigned retried;
  int unsigned errors;
  int unsigned data_beats;
  int unsigned grants;
  int unsigned early_grants;  // grants that came before the RETRY they answer
  longint last_grant_cycle = -1;
  longint grant_cycles[lgn_pkg::NUM_SLICES][2][$];  // cycle of every grant, by slice and class
  longint last_transfer_cycle[int unsigned];  // by request serial, the handshake with last set
  int unsigned completed;
  int unsigned beats_by_slice[lgn_pkg::NUM_SLICES];  // DATA beats taken, by the request's slice
  longint taken_cycle[lgn_pkg::NUM_SLICES] = '{default: -1};  // last response taken, by slice
  int unsigned watchdog_fails;

  // RETRY AND ERROR WITHOUT A TRACKER
  // An ERROR counts here only when the model knows the request is illegal or badly framed
  localparam longint ANSWER_BOUND = 64;  // plus S
  typedef struct {
    lgn_tb_request request;
    lgn_pkg::lgn_rsp_type_e rtype;
  } answer_t;
  answer_t answers[$];  // taken this cycle, judged once S of the cycle is known
  lgn_tb_request awaited_errors[$];  // accepted, ERROR expected, not yet answered
  int unsigned answers_judged[2];  // RETRY, ERROR
  longint answer_worst = -1;  // largest cycles less S
  string answer_worst_text;

  // Legal requests answered since reset that had a final lookup, for the counter check
  typedef struct {
    logic [lgn_pkg::LINE_ADDR_W-1:0] line;
    int unsigned part;
    bit read;
    bit stash;
  } lookup_t;
  lookup_t lookups[$];

  // STATE
  lgn_tb_request pending[$];
  lgn_tb_request parked[lgn_pkg::NUM_SLICES][2][$];
  int unsigned credits[lgn_pkg::NUM_SLICES][2];
  longint unspent_grants[lgn_pkg::NUM_SLICES][2][$];  // pulse cycles of the credits in hand
  lgn_tb_request outstanding[int unsigned];
  longint rid_freed[256];  // a rid rests a while, so a duplicate response is not taken as new
  lgn_tb_request current;  // request on the request channel
  int unsigned current_transfer;
  bit current_credited;
  bit response_open;  // a DATA response is between its first and last beat
  int unsigned response_rid;
  bit in_reset;
  bit stalled;  // held rsp_ready low with a response offered this cycle
  longint cycle;

  function new(int unsigned index, virtual lgn_port_if vif, lgn_ref_model model);
    this.index = index;
    this.vif   = vif;
    this.model = model;
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.rsp_ready = 1'b0;
  endfunction

  // TEST CALLS
  function void send(lgn_tb_request request);
    request.port = index;
    request.done = 0;
    if (!request.legal_header()) request.expect_error = 1'b1;
    pending.push_back(request);
  endfunction

  task execute(lgn_tb_request request);
    send(request);
    while (!request.done) @(posedge vif.clk_i);
  endtask

  task wait_idle();
    while (busy()) @(posedge vif.clk_i);
  endtask

  function bit busy();
    int unsigned parked_count = 0;
    foreach (parked[slice, cls]) parked_count += parked[slice][cls].size();
    return pending.size() != 0 || outstanding.size() != 0 || current != null || parked_count != 0;
  endfunction

  function int unsigned outstanding_count();
    return outstanding.size();
  endfunction

  // Drop everything; the design forgets it too
  function void reset();
    lookups.delete();
    foreach (outstanding[rid]) begin
      outstanding[rid].dropped = 1'b1;
      outstanding[rid].done = 1'b1;
      outstanding[rid].done_cycle = cycle;
    end
    outstanding.delete();
    foreach (parked[slice, cls]) begin
      foreach (parked[slice][cls][position]) begin
        parked[slice][cls][position].dropped = 1'b1;
        parked[slice][cls][position].done = 1'b1;
        parked[slice][cls][position].done_cycle = cycle;
      end
      parked[slice][cls].delete();
      grant_cycles[slice][cls].delete();
      unspent_grants[slice][cls].delete();
      credits[slice][cls] = 0;
    end
    if (current != null) begin
      current.dropped = 1'b1;
      current.done = 1'b1;
      current.done_cycle = cycle;
      current = null;
    end
    response_open = 0;
    answers.delete();
    awaited_errors.delete();
  endfunction

  // SELECTION
  function void release_rid(int unsigned rid);
    outstanding.delete(rid);
    rid_freed[rid] = cycle;
  endfunction

  function bit rid_resting(int unsigned candidate);
    return outstanding.exists(candidate) ||
        (rid_freed[candidate] != 0 && cycle - rid_freed[candidate] < 64);
  endfunction

  function bit rid_free(output int unsigned rid);
    for (int unsigned attempt = 0; attempt < 256; attempt++) begin
      int unsigned candidate = lgn_random::range(0, 255);
      if (!rid_resting(candidate)) begin
        rid = candidate;
        return 1'b1;
      end
    end
    for (int unsigned candidate = 0; candidate < 256; candidate++) begin
      if (!outstanding.exists(candidate)) begin
        rid = candidate;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit blocked(lgn_tb_request request);
    int unsigned slice = request.slice();
    int unsigned cls = request.cls();
    if (!hold_while_owed) return 1'b0;
    return parked[slice][cls].size() != 0;
  endfunction

  function void pick_next();
    int unsigned rid;
    if (outstanding.size() >= max_outstanding) return;
    if (!rid_free(rid)) return;

    // Resend a retried request once a credit is in hand, and no earlier than its offset
    // after the pulse of the oldest grant in hand
    foreach (parked[slice, cls]) begin
      if (parked[slice][cls].size() != 0 && credits[slice][cls] != 0) begin
        lgn_tb_request request = parked[slice][cls][0];
        longint grant_cycle = unspent_grants[slice][cls][0];
        if (request.resend_offset >= 0 && cycle < grant_cycle + request.resend_offset) continue;
        credits[slice][cls]--;
        void'(unspent_grants[slice][cls].pop_front());
        void'(parked[slice][cls].pop_front());
        request.grant_cycle = grant_cycle;
        start(request, rid, 1'b1);
        return;
      end
    end

    if (!lgn_random::percent(100 - request_gap_percent)) return;
    foreach (pending[position]) begin
      if (pending[position].not_before > cycle) continue;
      if (!blocked(pending[position])) begin
        lgn_tb_request request = pending[position];
        pending.delete(position);
        start(request, rid, request.force_credited);
        return;
      end
    end
  endfunction

  function void start(lgn_tb_request request, int unsigned rid, bit credited);
    request.rid = rid;
    request.credited = credited;
    request.offer_cycle = cycle;
    request.accept_cycle = -1;
    current = request;
    current_transfer = 0;
    if (credited && request.misframe_credited) request.expect_error = 1'b1;
    if (request.send_cycle < 0) begin
      request.send_cycle = cycle;
      request.stalls_at_send = lgn_report::stall_cycles;
      model.note_send(request);
      sent++;
    end
    outstanding[rid] = request;
    lgn_report::trace(request.line(), $sformatf(
                      "%s credited %0b sent, strobes %h, poison %0b%0b",
                      request.describe(),
                      credited,
                      written_mask(
                          request
                      ),
                      request.beat_poison[1],
                      request.beat_poison[0]
                      ));
  endfunction

  static function logic [63:0] written_mask(lgn_tb_request request);
    logic [63:0] mask;
    for (int index = 0; index < 64; index++) mask[index] = request.writes_byte(index);
    return mask;
  endfunction

  static function int unsigned transfer_count(lgn_tb_request request, bit credited);
    if (request.transfers != 0 && (credited || !request.misframe_credited))
      return request.transfers;
    return request.has_data() ? request.beat_count() : 1;
  endfunction

  function lgn_pkg::lgn_req_t beat_payload();
    lgn_pkg::lgn_req_t payload = '0;
    int unsigned beat = (current.first_beat() + current_transfer) % 2;
    payload.addr = current.addr;
    payload.len = current.len[lgn_pkg::LEN_W-1:0];
    payload.opcode = current.opcode;
    payload.part = current.part[lgn_pkg::PART_ID_W-1:0];
    payload.rid = current.rid[lgn_pkg::RID_W-1:0];
    payload.credited = current.credited;

    // Transfers past the legal count carry the header of a legal read of another line,
    // which the block must ignore
    if (current_transfer >= (current.has_data() ? current.beat_count() : 1)) begin
      payload.addr = current.addr ^ (lgn_pkg::ADDR_W'(current_transfer) << 12);
      payload.len = '1;
      payload.opcode = lgn_pkg::OPC_READ;
      payload.part = '0;
      payload.rid = current.rid[lgn_pkg::RID_W-1:0] ^ 8'h80;
      payload.credited = 1'b0;
    end

    if (current.has_data()) begin
      for (int index = 0; index < 32; index++) begin
        int unsigned line_byte = beat * 32 + index;
        payload.data[index*8+:8] = current.data[line_byte];
        payload.strb[index] = current.strobe[line_byte] &&
            (current.raw_strobes || current.in_range(line_byte));
      end
      payload.poison = current.beat_poison[beat];
    end
    payload.last = current_transfer + 1 == transfer_count(current, current.credited);
    return payload;
  endfunction

  // CYCLE
  function void drive();
    if (in_reset) begin
      idle_outputs();
      return;
    end
    if (current == null) pick_next();
    if (current != null) begin
      vif.req_valid = 1'b1;
      vif.req = beat_payload();
    end else begin
      vif.req_valid = 1'b0;
      vif.req = '0;
    end
    vif.rsp_ready = lgn_random::percent(response_ready_percent);
  endfunction

  function void sample ();
    if (in_reset) begin
      if (vif.req_ready)
        lgn_report::fail($sformatf("port %0d: request ready high during reset", index));
      return;
    end

    // Grants
    for (int bit_index = 0; bit_index < lgn_pkg::GRANT_W; bit_index++) begin
      if (vif.grant[bit_index]) begin
        if (!ignore_grants) begin
          credits[bit_index/2][bit_index%2]++;
          unspent_grants[bit_index/2][bit_index%2].push_back(cycle);
        end
        grant_cycles[bit_index/2][bit_index%2].push_back(cycle);
        if (parked[bit_index/2][bit_index%2].size() == 0) early_grants++;
        grants++;
        last_grant_cycle = cycle;
      end
    end

    // Request beat
    if (vif.req_valid && vif.req_ready) begin
      if (current.accept_cycle < 0) begin
        current.accept_cycle = cycle;
        current.stalls_at_accept = lgn_report::stall_cycles;
        if (current.expect_error && current.check) awaited_errors.push_back(current);
      end
      if (vif.req.last) begin
        last_transfer_cycle[current.serial] = cycle;
        current = null;
      end else begin
        current_transfer++;
      end
    end

    if (vif.rsp_valid && vif.rsp_ready) take_response(vif.rsp);
    if (vif.rsp_valid && !vif.rsp_ready) stalled = 1'b1;

    if (cycle % 32 == 0) check_bound();
  endfunction

  // RESPONSE WATCHDOG
  // The specification's bound, 64 (2L + 128) + S, counted from the header handshake of
  // each attempt. The same figure also limits the wait for acceptance and for a grant,
  // which the specification leaves open, so that a stuck port ends the test.
  function longint response_bound(longint stalls_since);
    return 64 * (2 * lgn_report::latency_bound + 128) + (lgn_report::stall_cycles - stalls_since);
  endfunction

  function void watchdog_fail(lgn_tb_request request, string what, longint bound);
    lgn_report::fail($sformatf("%s: %s within %0d cycles", request.describe(), what, bound));
    lgn_report::request_dump();
    watchdog_fails++;
    request.done = 1'b1;
    request.dropped = 1'b1;
    request.done_cycle = cycle;
  endfunction

  function void check_bound();
    foreach (outstanding[rid]) begin
      lgn_tb_request request = outstanding[rid];
      if (request.accept_cycle >= 0) begin
        longint bound = response_bound(request.stalls_at_accept);
        if (cycle - request.accept_cycle > bound) begin
          watchdog_fail(request, "no response", bound);
          release_rid(rid);
          break;
        end
      end else if (!request.unaccepted_reported && cycle - request.offer_cycle > response_bound(
              request.stalls_at_send
          )) begin
        // The request stays on the channel, since valid must hold until the handshake
        lgn_report::fail($sformatf(
                         "%s: not accepted within %0d cycles",
                         request.describe(),
                         response_bound(
                             request.stalls_at_send
                         )
                         ));
        lgn_report::request_dump();
        watchdog_fails++;
        request.unaccepted_reported = 1'b1;
      end
    end
    foreach (parked[slice, cls]) begin
      if (parked[slice][cls].size() != 0) begin
        lgn_tb_request request = parked[slice][cls][0];
        longint bound = response_bound(request.stalls_at_send);
        if (cycle - request.retry_cycle > bound) begin
          watchdog_fail(request, "retried and not granted", bound);
          void'(parked[slice][cls].pop_front());
        end
      end
    end
  endfunction

  function void take_response(lgn_pkg::lgn_rsp_t rsp);
    lgn_tb_request request;
    int unsigned   rid = int'(rsp.rid);
    if (response_open && rid != response_rid) begin
      lgn_report::fail($sformatf(
                       "port %0d: rid %0d interleaved into the DATA response of rid %0d",
                       index,
                       rid,
                       response_rid
                       ));
    end
    if (!outstanding.exists(rid)) begin
      lgn_report::fail($sformatf(
                       "port %0d: %s response for rid %0d, which is not outstanding",
                       index,
                       rsp.rtype.name(),
                       rid
                       ));
      return;
    end
    request = outstanding[rid];
    taken_cycle[request.slice()] = cycle;
    if (rsp.rtype == lgn_pkg::RSP_RETRY ||
        (rsp.rtype == lgn_pkg::RSP_ERROR && request.expect_error && request.check))
      answers.push_back('{request, rsp.rtype});
    if (request.first_beat_cycle < 0) request.first_beat_cycle = cycle;

    case (rsp.rtype)
      lgn_pkg::RSP_RETRY: begin
        check_single(request, rsp);
        if (int'(rsp.slice) != request.slice() || int'(rsp.cls) != request.cls())
          lgn_report::fail(
              $sformatf(
              "%s: RETRY names slice %0d class %0d", request.describe(), rsp.slice, rsp.cls));
        if (request.credited)
          lgn_report::fail($sformatf("%s: credited request was retried", request.describe()));
        retried++;
        request.retries++;
        request.retry_cycle = cycle;
        request.first_beat_cycle = -1;
        release_rid(rid);
        if (request.expect_error) begin
          request.rtype = rsp.rtype;
          finish(request);
        end else if (ignore_grants) begin
          request.rtype = rsp.rtype;
          request.dropped = 1'b1;
          request.done = 1'b1;
          request.done_cycle = cycle;
        end else begin
          parked[request.slice()][request.cls()].push_back(request);
        end
      end
      lgn_pkg::RSP_DATA: begin
        int unsigned beat = request.first_beat() + request.beats_received;
        if (request.is_write() || request.expect_error || beat > request.last_beat()) begin
          lgn_report::fail($sformatf("%s: unexpected DATA beat", request.describe()));
          release_rid(rid);
          return;
        end
        for (int index = 0; index < 32; index++)
        request.rdata[beat*32+index] = rsp.data[index*8+:8];
        request.rpoison[beat] = rsp.poison;
        request.beats_received++;
        data_beats++;
        beats_by_slice[request.slice()]++;
        if (rsp.last != (beat == request.last_beat()))
          lgn_report::fail($sformatf(
                           "%s: last flag %0b on beat %0d", request.describe(), rsp.last, beat));
        response_open = !rsp.last;
        response_rid  = rid;
        if (rsp.last) begin
          request.rtype = lgn_pkg::RSP_DATA;
          finish(request);
        end
      end
      default: begin
        check_single(request, rsp);
        if (request.beats_received != 0)
          lgn_report::fail($sformatf("%s: %s after DATA beats", request.describe(), rsp.rtype.name()
                           ));
        if (rsp.rtype == lgn_pkg::RSP_ERROR) errors++;
        request.rtype = rsp.rtype;
        finish(request);
      end
    endcase
  endfunction

  // Called once a cycle after every port has sampled and the stall count has taken this
  // cycle, so S runs from the handshake cycle to the answer cycle, both included
  function void judge_answers();
    lgn_tb_request still_awaited[$];
    if (answers.size() == 0 && awaited_errors.size() == 0) return;
    foreach (answers[index]) begin
      lgn_tb_request request = answers[index].request;
      int unsigned kind = answers[index].rtype == lgn_pkg::RSP_RETRY ? 0 : 1;
      if (request.accept_cycle < 0) continue;
      answers_judged[kind]++;
      void'(judge_answer(request, answers[index].rtype.name(), 1'b1));
    end
    answers.delete();

    foreach (awaited_errors[index]) begin
      lgn_tb_request request = awaited_errors[index];
      if (request.done || request.dropped || request.answer_overdue) continue;
      if (!judge_answer(request, "ERROR", 1'b0)) still_awaited.push_back(request);
    end
    awaited_errors = still_awaited;
  endfunction

  // Returns 1 once the request is judged: answered, or overdue without an answer
  function bit judge_answer(lgn_tb_request request, string rtype, bit answered);
    longint stalls = lgn_report::stall_cycles - request.stalls_at_accept;
    longint waited = cycle - request.accept_cycle;
    longint bound = ANSWER_BOUND + stalls;
    if (answered && waited - stalls > answer_worst) begin
      answer_worst = waited - stalls;
      answer_worst_text = $sformatf("%s of port %0d slice %0d, %0d cycles with S %0d", rtype,
                                    index, request.slice(), waited, stalls);
    end
    if (waited <= bound) return answered;
    if (request.answer_overdue) return 1'b1;
    request.answer_overdue = 1'b1;
    lgn_report::fail($sformatf(
                     "port %0d slice %0d rid %0d: %s %0d cycles after the handshake, bound 64 + S = %0d (S %0d), %s",
                     index, request.slice(), request.rid,
                     answered ? rtype : $sformatf("no %s", rtype), waited, bound, stalls,
                     request.describe()));
    return 1'b1;
  endfunction

  function void check_single(lgn_tb_request request, lgn_pkg::lgn_rsp_t rsp);
    if (!rsp.last)
      lgn_report::fail($sformatf("%s: %s without last", request.describe(), rsp.rtype.name()));
    response_open = 0;
  endfunction

  function void finish(lgn_tb_request request);
    lgn_report::trace(request.line(), $sformatf(
                      "%s answered %s, poison %0b%0b",
                      request.describe(),
                      request.rtype.name(),
                      request.rpoison[1],
                      request.rpoison[0]
                      ));
    release_rid(request.rid);
    request.done_cycle = cycle;
    request.done = 1'b1;
    if (request.rtype != lgn_pkg::RSP_RETRY) accepted++;
    completed++;
    if (request.rtype != lgn_pkg::RSP_RETRY && !request.expect_error) begin
      lookup_t entry;
      entry.line  = request.line();
      entry.part  = request.part;
      entry.read  = !request.is_write();
      entry.stash = request.opcode == lgn_pkg::OPC_STASH;
      lookups.push_back(entry);
    end
    model.complete(request);
  endfunction
endclass
