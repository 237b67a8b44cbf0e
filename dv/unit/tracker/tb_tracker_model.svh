// TRACKER REFERENCE MODEL

typedef enum int {
  ST_FREE,
  ST_QUEUED,
  ST_PIPE,
  ST_READ_HIT,
  ST_WRITE_HIT,
  ST_MISS,
  ST_PARKED,
  ST_SET_WAIT,
  ST_NO_ALLOC,
  ST_VIC_HIT,
  ST_VIC_WAIT,
  ST_REPLAY
} track_state_e;

track_state_e state[NUM_TRK];
lgn_trk_attr_t attr[NUM_TRK];
longint age[NUM_TRK];  // allocation order
longint alloc_at[NUM_TRK];
longint alloc_seq;
longint freed_at[NUM_TRK];
longint outcome_at[NUM_TRK];

// Line entry and chain
logic has_entry[NUM_TRK];
logic completed[NUM_TRK];  // the point after which the chain behind may go on
longint completed_at[NUM_TRK];
int link[NUM_TRK];
logic link_done[NUM_TRK];

// Wake bookkeeping
longint wake_from[NUM_TRK];  // -1 while no wake is allowed
longint wait_since[NUM_TRK];  // set wait outcome of the current wait, -1 when none
longint wake_by[NUM_TRK];  // 0 when no deadline

// Allocation
int way[NUM_TRK];
logic alloc_busy[NUM_TRK];
longint alloc_end_at[NUM_TRK];
longint install_done_at[NUM_TRK];
logic install_op_issued[NUM_TRK];  // install op taken from the wake port
logic install_op_done[NUM_TRK];  // its outcome, the end of the allocation
longint free_lag[NUM_TRK];  // cycles from the free to the class counts
longint last_alloc_end[int unsigned];  // per set

// Memory read
logic fill_need[NUM_TRK];
logic fill_issued[NUM_TRK];
logic fill_done[NUM_TRK];
logic fill_err[NUM_TRK];
logic fail_op_issued[NUM_TRK];
logic fail_op_done[NUM_TRK];

// Victim and write-back
logic wb_need[NUM_TRK];
logic [LINE_ADDR_W-1:0] vic_line[NUM_TRK];
logic vic_read_issued[NUM_TRK];
int vic_beats_done[NUM_TRK];
logic vic_captured[NUM_TRK];
longint vic_captured_at[NUM_TRK];
logic wb_issued[NUM_TRK];
logic wb_done[NUM_TRK];
longint wb_done_at[NUM_TRK];
int readers[NUM_TRK];
logic reader_counted[NUM_TRK];

// Write without allocation
logic direct_write[NUM_TRK];
logic direct_issued[NUM_TRK];
logic direct_done[NUM_TRK];
longint direct_done_at[NUM_TRK];
logic direct_err[NUM_TRK];

// Data array accesses
logic hit_issued[NUM_TRK];
logic install_issued[NUM_TRK];
int da_beats_left[NUM_TRK];

// Error events not sent yet
int events_owed[NUM_TRK];

// Response
logic lbuf_rsp_given[NUM_TRK];
logic rsp_given[NUM_TRK];
logic rsp_complete[NUM_TRK];

// Chains per line in joining order, and memory transactions open per line
int chain[logic [LINE_ADDR_W-1:0]][$];
int open_lines[logic [LINE_ADDR_W-1:0]];
int reads_outstanding;
int reads_outstanding_max;

// Expected and seen error events
typedef struct {
  lgn_err_code_e code;
  logic [ERR_INFO_W-1:0] info;
  longint at;
  int trk;
  logic seen;
} err_expect_t;
err_expect_t err_expect[$];

// Cover counts
int unsigned cover_outcome[lgn_tp_out_e];
int unsigned cover_stale_link;
int unsigned cover_end_replay;  // lookups replayed for an allocation end after T2
int unsigned cover_cam_forward;
int unsigned cover_victim_forward;
int unsigned cover_cam_late;  // lookups that took an outcome of T0 + 1 from the pipeline
int unsigned cover_vic_hit_served;
int unsigned cover_err_events;
int unsigned cover_same_cycle_errors;
int unsigned cover_busy_hit;  // lookups of a line whose way is still busy
int unsigned cover_extra_events;  // events carried in the extra count of another
int unsigned cover_reset_busy;  // trackers in use when the second reset came
int unsigned cover_vic_ended_alive;  // lookups of a victim line after its B, tracker in use
int unsigned cover_vic_ended_free;  // the same once the tracker is free
int unsigned cover_wakes;
int unsigned cover_parked_on[track_state_e];  // state of the link that a lookup parked behind
int unsigned cover_wake_held;  // cycles with a wake request not taken
int unsigned cover_set_order;  // set waiters woken ahead of a younger one of the same cause
int unsigned cover_vic_b_near;  // victim reads decided within two cycles of the holder's B
int unsigned cover_head_reissue;  // lookups by a head holding its entry, joiner behind it
int unsigned cover_decoy_keys;  // outcomes given search keys that name another write-back
int unsigned cover_holder_gone;  // victim outcomes whose holder check failed at T4
int unsigned cover_own_write_back;  // misses whose memory access waits for a write-back

function automatic void model_reset();
  alloc_seq = 0;
  err_expect.delete();
  chain.delete();
  open_lines.delete();
  last_alloc_end.delete();
  foreach (tags[key]) tags[key].owner = -1;
  reads_outstanding = 0;
  reads_outstanding_max = 0;
  for (int t = 0; t < trackers; t++) begin
    state[t] = ST_FREE;
    freed_at[t] = -100;
    free_lag[t] = FREE_COUNT_LAG;
    alloc_at[t] = -100;
    attr[t] = '0;
    clear_tracker(t);
  end
endfunction

function automatic void clear_tracker(input int t);
  has_entry[t] = 1'b0;
  completed[t] = 1'b0;
  completed_at[t] = 0;
  link[t] = -1;
  link_done[t] = 1'b0;
  wake_from[t] = -1;
  wake_by[t] = 0;
  wait_since[t] = -1;
  way[t] = -1;
  alloc_busy[t] = 1'b0;
  alloc_end_at[t] = -100;
  install_done_at[t] = -100;
  install_op_issued[t] = 1'b0;
  install_op_done[t] = 1'b0;
  fill_need[t] = 1'b0;
  fill_issued[t] = 1'b0;
  fill_done[t] = 1'b0;
  fill_err[t] = 1'b0;
  fail_op_issued[t] = 1'b0;
  fail_op_done[t] = 1'b0;
  wb_need[t] = 1'b0;
  vic_line[t] = '0;
  vic_read_issued[t] = 1'b0;
  vic_beats_done[t] = 0;
  vic_captured[t] = 1'b0;
  vic_captured_at[t] = 0;
  wb_issued[t] = 1'b0;
  wb_done[t] = 1'b0;
  wb_done_at[t] = -100;
  readers[t] = 0;
  reader_counted[t] = 1'b0;
  direct_write[t] = 1'b0;
  direct_issued[t] = 1'b0;
  direct_done[t] = 1'b0;
  direct_done_at[t] = -100;
  direct_err[t] = 1'b0;
  hit_issued[t] = 1'b0;
  install_issued[t] = 1'b0;
  da_beats_left[t] = 0;
  lbuf_rsp_given[t] = 1'b0;
  rsp_given[t] = 1'b0;
  rsp_complete[t] = 1'b0;
  events_owed[t] = 0;
  outcome_at[t] = 0;
endfunction

function automatic logic is_write(input int t);
  return attr[t].kind == KIND_WRITE || attr[t].kind == KIND_STASH;
endfunction

function automatic string who(input int t);
  return $sformatf("tracker %0d (%s line %h)", t, attr[t].kind.name(), attr[t].line);
endfunction

function automatic void allow_wake(input int t);
  if (wake_from[t] >= 0) return;
  wake_from[t] = cycle;
  wake_by[t]   = cycle + WAKE_BOUND;
endfunction

// A line entry that the CAM must still answer for
function automatic logic entry_alive(input int t);
  return state[t] != ST_FREE && has_entry[t] && !completed[t];
endfunction

function automatic logic victim_live(input int t, input logic [LINE_ADDR_W-1:0] line);
  return state[t] != ST_FREE && wb_need[t] && !wb_done[t] && vic_line[t] == line;
endfunction

function automatic int victim_holder(input logic [LINE_ADDR_W-1:0] line);
  for (int t = 0; t < trackers; t++) if (victim_live(t, line)) return t;
  return -1;
endfunction

// ALLOCATION
function automatic void model_alloc(input int t, input lgn_trk_attr_t value);
  if (state[t] != ST_FREE) fail($sformatf("ingress allocated busy %s", who(t)));
  clear_tracker(t);
  note($sformatf(
       "alloc %0d %s line %h part %0d beats %b full %0d",
       t,
       value.kind.name(),
       value.line,
       value.part,
       value.beats,
       value.full
       ));
  state[t] = ST_QUEUED;
  attr[t] = value;
  age[t] = alloc_seq++;
  alloc_at[t] = cycle;
endfunction

// COMPLETION POINTS
function automatic void complete_point(input int t);
  if (completed[t]) return;
  completed[t] = 1'b1;
  completed_at[t] = cycle;
  release_links(t);
endfunction

function automatic void release_links(input int t);
  for (int v = 0; v < trackers; v++) begin
    if (link[v] != t || link_done[v]) continue;
    if (state[v] == ST_PARKED) begin
      link_done[v] = 1'b1;
      allow_wake(v);
    end else if (state[v] == ST_REPLAY) begin
      link_done[v] = 1'b1;
      allow_wake(v);
    end
  end
endfunction

function automatic void alloc_end(input int t);
  int unsigned set;
  if (!alloc_busy[t]) return;
  alloc_busy[t] = 1'b0;
  alloc_end_at[t] = cycle;
  set = set_of(attr[t].line);
  last_alloc_end[set] = cycle;
  tag_busy_clear(set, way[t]);
  wake_set(set);
endfunction

// Every end of an allocation wakes its set. Only the oldest waiter, whose current wait
// began first, gets a deadline, because the others may wait for the allocation that the
// oldest one makes.
function automatic void wake_set(input int unsigned set);
  int oldest;
  oldest = -1;
  for (int v = 0; v < trackers; v++) begin
    if (state[v] != ST_SET_WAIT || set_of(attr[v].line) != set) continue;
    if (wake_from[v] < 0) wake_from[v] = cycle;
    if (oldest < 0 || wait_since[v] < wait_since[oldest]) oldest = v;
  end
  if (oldest >= 0 && wake_by[oldest] == 0) wake_by[oldest] = cycle + WAKE_BOUND;
endfunction

function automatic void try_free(input int t);
  logic done;
  if (state[t] == ST_FREE) return;
  done = rsp_complete[t] && readers[t] == 0 && da_beats_left[t] == 0 && events_owed[t] == 0;
  if (wb_need[t]) done &= wb_done[t] && vic_captured[t];
  if (direct_write[t]) done &= direct_done[t];
  if (fill_need[t] && fill_issued[t]) done &= fill_done[t];
  if (fill_err[t] && state[t] == ST_MISS) done &= fail_op_done[t];
  if (!fill_err[t] && state[t] == ST_MISS) done &= install_op_done[t];
  if (!done) return;
  note($sformatf("free %0d", t));
  if (has_entry[t] && !completed[t]) complete_point(t);
  state[t] = ST_FREE;
  freed_at[t] = cycle;
  // A B is registered before it reaches the trackers, so the counts see it a cycle later
  free_lag[t] = FREE_COUNT_LAG;
  if ((wb_need[t] && wb_done_at[t] == cycle) || (direct_write[t] && direct_done_at[t] == cycle))
    free_lag[t] = FREE_COUNT_LAG_B;
  // A tracker waiting on a link that is freed may go on as well
  release_links(t);
endfunction

// OUTCOME AT T4
function automatic void join_chain(input int t);
  if (has_entry[t]) return;
  has_entry[t] = 1'b1;
  chain[attr[t].line].push_back(t);
endfunction

function automatic void model_outcome(input lgn_tp_out_t out, input int replay_tail);
  int t;
  int u;
  t = out.trk;
  note($sformatf(
       "outcome %s trk %0d line %h way %0d fill %0d wb %0d victim %h link %0d",
       out.kind.name(),
       t,
       out.line,
       out.way,
       out.need_fill,
       out.victim_wb,
       out.victim_line,
       out.link
       ));
  cover_outcome[out.kind]++;
  if (out.kind != TP_OUT_INSTALL) outcome_at[t] = cycle;
  if (out.kind != TP_OUT_SET_WAIT) wait_since[t] = -1;
  wake_from[t] = -1;
  wake_by[t] = 0;
  link[t] = -1;
  link_done[t] = 1'b0;
  case (out.kind)
    TP_OUT_READ_HIT, TP_OUT_WRITE_HIT: begin
      state[t] = (out.kind == TP_OUT_READ_HIT) ? ST_READ_HIT : ST_WRITE_HIT;
      way[t] = out.way;
      hit_issued[t] = 1'b1;
      complete_point(t);
    end
    TP_OUT_MISS: begin
      state[t] = ST_MISS;
      way[t] = out.way;
      alloc_busy[t] = 1'b1;
      fill_need[t] = out.need_fill;
      wb_need[t] = out.victim_wb;
      vic_line[t] = out.victim_line;
      vic_read_issued[t] = out.victim_wb;
      join_chain(t);
    end
    TP_OUT_PARKED: begin
      state[t] = ST_PARKED;
      link[t] = out.link;
      link_done[t] = 1'b0;
      join_chain(t);
      u = out.link;
      cover_parked_on[state[u]]++;
      // A link that has already ended gives no wake, so the tracker must go again at once
      if (state[u] == ST_FREE || completed[u] || !has_entry[u] || attr[u].line != out.line) begin
        link_done[t] = 1'b1;
        allow_wake(t);
        cover_stale_link++;
      end
    end
    TP_OUT_SET_WAIT: begin
      state[t] = ST_SET_WAIT;
      wait_since[t] = cycle;
      join_chain(t);
    end
    TP_OUT_NO_ALLOC: begin
      state[t] = ST_NO_ALLOC;
      join_chain(t);
      if (is_write(t)) direct_write[t] = 1'b1;
      else fill_need[t] = 1'b1;
    end
    // A read served from the write-back buffer lets the chain behind it go on at T4. When
    // the write response of the victim arrives in the same cycle, the design may serve the
    // read from the buffer or send it again.
    TP_OUT_VIC_HIT: begin
      state[t] = ST_VIC_HIT;
      link[t] = out.link;
      u = out.link;
      if (wb_done[u] && cycle - wb_done_at[u] <= 2) cover_vic_b_near++;
      if (victim_live(u, out.line)) begin
        readers[u]++;
        reader_counted[t] = 1'b1;
        complete_point(t);
        if (bdone_now && bdone_done_now.trk == u) wake_from[t] = cycle;
      end else begin
        link_done[t] = 1'b1;
        allow_wake(t);
        cover_stale_link++;
      end
    end
    TP_OUT_VIC_WAIT: begin
      state[t] = ST_VIC_WAIT;
      link[t]  = out.link;
      join_chain(t);
      if (!victim_live(out.link, out.line)) begin
        link_done[t] = 1'b1;
        allow_wake(t);
        cover_stale_link++;
      end
    end
    // A replayed lookup takes a line entry and goes again after the chain that its CAM
    // answer named, or at once
    TP_OUT_REPLAY: begin
      state[t] = ST_REPLAY;
      u = replay_tail;
      if (!has_entry[t] && u >= 0 && u != t && state[u] != ST_FREE && has_entry[u] &&
          !completed[u] && attr[u].line == out.line)
        link[t] = u;
      else allow_wake(t);
      join_chain(t);
    end
    // These outcomes reach the tracker one cycle later, at T5, so the counts drop as late
    // as after a B
    TP_OUT_FILL_FAIL: begin
      fail_op_done[t] = 1'b1;
      complete_point(t);
      alloc_end(t);
      try_free(t);
      if (state[t] == ST_FREE) free_lag[t] = FREE_COUNT_LAG_B;
    end
    TP_OUT_INSTALL: begin
      install_op_done[t] = 1'b1;
      alloc_end(t);
      try_free(t);
      if (state[t] == ST_FREE) free_lag[t] = FREE_COUNT_LAG_B;
    end
    default: fail($sformatf("bench sent outcome %s", out.kind.name()));
  endcase
endfunction

// DUT EVENTS, CHECKED AGAINST THE STATE BEFORE THIS CYCLE

function automatic void on_wake(input int t, input lgn_tp_op_e op);
  note($sformatf("wake %0d %s", t, op.name()));
  if (state[t] == ST_FREE) begin
    fail($sformatf("wake of free tracker %0d", t));
    return;
  end
  if (op == TP_OP_FILL_FAIL) begin
    if (!(state[t] == ST_MISS && fill_done[t] && fill_err[t] && !fail_op_issued[t]))
      fail($sformatf("fill-fail wake of %s without a failed fill", who(t)));
    if (install_op_issued[t]) fail($sformatf("fill-fail wake of %s after its install", who(t)));
    fail_op_issued[t] = 1'b1;
    wake_by[t] = 0;
    return;
  end

  // Install once per allocation, after the fill is written into the data array
  if (op == TP_OP_INSTALL) begin
    if (state[t] != ST_MISS)
      fail($sformatf("install wake of %s in state %s", who(t), state[t].name()));
    else if (install_op_issued[t]) fail($sformatf("second install wake of %s", who(t)));
    else if (fill_err[t] || fail_op_issued[t])
      fail($sformatf("install wake of %s after a failed fill", who(t)));
    else if (!install_issued[t] || da_beats_left[t] != 0 || install_done_at[t] < 0)
      fail($sformatf("install wake of %s before its fill is written", who(t)));
    install_op_issued[t] = 1'b1;
    wake_by[t] = 0;
    return;
  end
  if (op != TP_OP_REQ) begin
    fail($sformatf("wake of %s with op %s", who(t), op.name()));
    return;
  end
  if (!(state[t] inside {ST_PARKED, ST_SET_WAIT, ST_VIC_WAIT, ST_REPLAY, ST_VIC_HIT}) ||
      wake_from[t] < 0) begin
    fail($sformatf(
         "%s woken in state %s without a cause (link %0d)", who(t), state[t].name(), link[t]));
  end
  if (state[t] == ST_VIC_HIT && reader_counted[t]) begin
    if (lbuf_rsp_given[t]) fail($sformatf("%s woken after its response", who(t)));
    reader_counted[t] = 1'b0;
    readers[link[t]]--;
    try_free(link[t]);
  end
  // Waiters of a set go oldest first, also when one end of an allocation wakes several
  if (state[t] == ST_SET_WAIT) begin
    for (int v = 0; v < trackers; v++) begin
      if (v == t || state[v] != ST_SET_WAIT) continue;
      if (set_of(attr[v].line) != set_of(attr[t].line)) continue;
      if (wait_since[v] < wait_since[t] && wake_from[v] >= 0 && wake_from[v] <= wake_from[t])
        fail($sformatf(
             "set waiter %0d (waiting since %0d) woken before older waiter %0d (since %0d)",
             t,
             wait_since[t],
             v,
             wait_since[v]
             ));
      if (wait_since[v] > wait_since[t] && wake_from[v] >= 0 && wake_from[v] == wake_from[t])
        cover_set_order++;
    end
  end
  state[t] = ST_PIPE;
  wake_from[t] = -1;
  wake_by[t] = 0;
  cover_wakes++;
endfunction

function automatic void on_axi_read(input lgn_mem_rd_t rd);
  int t;
  int u;
  t = rd.trk;
  note($sformatf("axi read %0d line %h", t, rd.line));
  if (!((state[t] == ST_MISS || state[t] == ST_NO_ALLOC) && fill_need[t] && !fill_issued[t]))
    fail($sformatf("memory read by %s in state %s not expected", who(t), state[t].name()));
  if (rd.line != attr[t].line) fail($sformatf("memory read of line %h by %s", rd.line, who(t)));
  u = victim_holder(rd.line);
  if (u >= 0)
    fail($sformatf("memory read of line %h while tracker %0d holds its write-back", rd.line, u));
  if (open_lines.exists(rd.line) && open_lines[rd.line] > 0)
    fail($sformatf("memory read of line %h while another access to it is open", rd.line));
  if (reads_outstanding >= MEM_READS)
    fail($sformatf("memory read issued with %0d reads outstanding", reads_outstanding));
  fill_issued[t] = 1'b1;
  open_lines[rd.line] = open_lines.exists(rd.line) ? open_lines[rd.line] + 1 : 1;
  reads_outstanding++;
  if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
endfunction

function automatic void on_axi_write(input lgn_mem_wr_t wr);
  int t;
  int u;
  t = wr.trk;
  note($sformatf("axi write %0d line %h src %s", t, wr.line, wr.src.name()));
  if (wr.src == LB_VIC) begin
    if (!(state[t] != ST_FREE && wb_need[t] && !wb_issued[t]))
      fail($sformatf("write-back by %s not expected", who(t)));
    else if (wr.line != vic_line[t])
      fail($sformatf("write-back of line %h by %s, victim is %h", wr.line, who(t), vic_line[t]));
    if (!vic_captured[t])
      fail($sformatf("write-back by %s before its victim data was captured", who(t)));
    wb_issued[t] = 1'b1;
  end else begin
    if (!(state[t] == ST_NO_ALLOC && direct_write[t] && !direct_issued[t]))
      fail($sformatf("memory write by %s in state %s not expected", who(t), state[t].name()));
    if (wr.line != attr[t].line) fail($sformatf("memory write of line %h by %s", wr.line, who(t)));
    u = victim_holder(wr.line);
    if (u >= 0)
      fail($sformatf("memory write of line %h while tracker %0d holds its write-back", wr.line, u));
    direct_issued[t] = 1'b1;
  end
  if (open_lines.exists(wr.line) && open_lines[wr.line] > 0)
    fail($sformatf("memory write of line %h while another access to it is open", wr.line));
  open_lines[wr.line] = open_lines.exists(wr.line) ? open_lines[wr.line] + 1 : 1;
endfunction

function automatic void on_lbuf_rsp(input lgn_lbuf_rsp_req_t req);
  int t;
  t = req.trk;
  note($sformatf("lbuf response %0d src %s holder %0d", t, req.src.name(), req.holder));
  if (req.beats != attr[t].beats || req.port != attr[t].port || req.rid != attr[t].rid)
    fail($sformatf(
         "line buffer response of %s has beats %b port %0d rid %0d",
         who(
             t
         ),
         req.beats,
         req.port,
         req.rid
         ));
  if (lbuf_rsp_given[t]) fail($sformatf("second line buffer response of %s", who(t)));
  lbuf_rsp_given[t] = 1'b1;
  if (req.src == LB_REQ) begin
    if (!((state[t] == ST_MISS || state[t] == ST_NO_ALLOC) && !is_write(
            t
        ) && fill_done[t] && !fill_err[t]))
      fail($sformatf("request-line response of %s in state %s not expected", who(t), state[t].name()
           ));
    if (req.holder != t)
      fail($sformatf("request-line response of %s names holder %0d", who(t), req.holder));
  end else begin
    if (state[t] != ST_VIC_HIT || !reader_counted[t])
      fail($sformatf("victim-line response of %s in state %s not expected", who(t), state[t].name()
           ));
    else if (req.holder != link[t])
      fail($sformatf(
           "victim-line response of %s names holder %0d, link %0d", who(t), req.holder, link[t]));
    else if (!vic_captured[link[t]])
      fail($sformatf(
           "victim-line response of %s before tracker %0d captured its victim", who(t), link[t]));
    cover_vic_hit_served++;
  end
endfunction

function automatic void on_lbuf_rsp_done(input int t);
  note($sformatf("lbuf response done %0d", t));
  rsp_complete[t] = 1'b1;
  if (state[t] == ST_VIC_HIT && reader_counted[t]) begin
    readers[link[t]]--;
    try_free(link[t]);
  end
  try_free(t);
endfunction

// Hits and victim reads go to the data array from the tag pipeline at T4, so the
// tracker sends only installs
function automatic void on_da_req(input lgn_da_req_t req);
  int t;
  t = req.trk;
  note($sformatf("da request %s %0d line %h way %0d", req.op.name(), t, req.line, req.way));
  if (req.op != DA_WR_FILL) begin
    fail($sformatf("data array op %s from %s", req.op.name(), who(t)));
    return;
  end
  if (!(state[t] == ST_MISS && !install_issued[t]))
    fail($sformatf("install by %s in state %s not expected", who(t), state[t].name()));
  else if (fill_need[t] && !(fill_done[t] && !fill_err[t]))
    fail($sformatf("install by %s before a good fill", who(t)));
  if (req.line != attr[t].line || req.way != way[t] || req.beats != 2'b11)
    fail($sformatf("install of %s: line %h way %0d beats %b", who(t), req.line, req.way, req.beats
         ));
  install_issued[t] = 1'b1;
  complete_point(t);
endfunction

function automatic void on_da_done(input lgn_da_done_t done);
  int t;
  t = done.trk;
  if (done.op == DA_RD_VICTIM) begin
    vic_beats_done[t]++;
    return;
  end
  da_beats_left[t]--;
  if (done.op == DA_RD_HIT && da_beats_left[t] == 0) rsp_complete[t] = 1'b1;
  // The allocation goes on until the outcome of the install op, which is now due
  if (done.op == DA_WR_FILL && da_beats_left[t] == 0) begin
    install_done_at[t] = cycle;
    wake_by[t] = cycle + WAKE_BOUND;
  end
  try_free(t);
endfunction

function automatic void on_vic_done(input int t);
  vic_captured[t] = 1'b1;
  vic_captured_at[t] = cycle;
  try_free(t);
endfunction

function automatic int tracker_of(input logic [PORT_W-1:0] port, input logic [RID_W-1:0] rid);
  for (int t = 0; t < trackers; t++) begin
    if (state[t] != ST_FREE && attr[t].port == port && attr[t].rid == rid) return t;
  end
  return -1;
endfunction

function automatic void on_rsp(input lgn_slice_rsp_t rsp);
  int   t;
  logic ok;
  t = tracker_of(rsp.port, rsp.rsp.rid);
  note($sformatf("response %s %0d", rsp.rsp.rtype.name(), t));
  if (t < 0) begin
    fail(
        $sformatf(
        "response %s to port %0d rid %0d of no tracker", rsp.rsp.rtype.name(), rsp.port, rsp.rsp.rid
        ));
    return;
  end
  if (!rsp.rsp.last) fail($sformatf("response of %s without last", who(t)));
  if (rsp_given[t]) fail($sformatf("second response of %s", who(t)));
  ok = 1'b0;
  if (rsp.rsp.rtype == RSP_ACK) begin
    case (state[t])
      ST_WRITE_HIT: ok = hit_issued[t];
      ST_MISS: ok = is_write(t) && install_issued[t];
      ST_NO_ALLOC: ok = direct_write[t] && direct_done[t] && !direct_err[t];
      default: ok = 1'b0;
    endcase
  end else if (rsp.rsp.rtype == RSP_ERROR) begin
    case (state[t])
      // The ERROR may come before the fill-fail op has reached T4
      ST_MISS: ok = fill_done[t] && fill_err[t];
      ST_NO_ALLOC: ok = (fill_done[t] && fill_err[t]) || (direct_done[t] && direct_err[t]);
      default: ok = 1'b0;
    endcase
  end
  if (!ok)
    fail($sformatf(
         "response %s of %s in state %s not expected", rsp.rsp.rtype.name(), who(t), state[t].name()
         ));
  rsp_given[t] = 1'b1;
  rsp_complete[t] = 1'b1;
  if (state[t] == ST_NO_ALLOC || (state[t] == ST_MISS && fill_err[t])) complete_point(t);
  try_free(t);
endfunction

// BENCH EVENTS INTO THE DUT
function automatic void expect_err(input lgn_err_code_e code, input logic [LINE_ADDR_W-1:0] line,
                                   input int t);
  err_expect_t entry;
  entry.code = code;
  entry.trk  = t;
  entry.info = ERR_INFO_W'({line, 6'b0});
  entry.at   = cycle;
  entry.seen = 1'b0;
  err_expect.push_back(entry);
  events_owed[t]++;
endfunction

function automatic void on_fill_done(input lgn_mem_done_t done);
  int t;
  t = done.trk;
  note($sformatf("fill done %0d err %0d", t, done.err));
  fill_done[t] = 1'b1;
  fill_err[t]  = done.err;
  reads_outstanding--;
  open_lines[attr[t].line]--;
  if (done.err) expect_err(ERR_AXI_RRESP, attr[t].line, t);
  if (state[t] == ST_MISS && done.err) wake_by[t] = cycle + WAKE_BOUND;
  if (state[t] == ST_NO_ALLOC) complete_point(t);
  try_free(t);
endfunction

function automatic void on_bdone(input lgn_mem_done_t done);
  int t;
  logic [LINE_ADDR_W-1:0] line;
  t = done.trk;
  note($sformatf("b done %0d err %0d", t, done.err));
  if (wb_issued[t] && !wb_done[t]) begin
    wb_done[t] = 1'b1;
    wb_done_at[t] = cycle;
    line = vic_line[t];
    for (int v = 0; v < trackers; v++) begin
      if (state[v] == ST_VIC_HIT && link[v] == t && cycle - outcome_at[v] <= 2) cover_vic_b_near++;
      if (state[v] == ST_VIC_WAIT && link[v] == t && !link_done[v]) begin
        link_done[v] = 1'b1;
        allow_wake(v);
      end
    end
  end else begin
    direct_done[t] = 1'b1;
    direct_done_at[t] = cycle;
    direct_err[t] = done.err;
    line = attr[t].line;
    complete_point(t);
  end
  open_lines[line]--;
  if (done.err) expect_err(ERR_AXI_BRESP, line, t);
  try_free(t);
endfunction

// Events of one record in one cycle go out as one, with the number of the others in extra.
// Which one is sent is not specified, so the others are taken from the events due in this
// cycle, then from the oldest owed. An event is due two cycles after its fill completion
// and three after its B, which is registered first.
function automatic void mark_event_seen(input int index);
  err_expect[index].seen = 1'b1;
  events_owed[err_expect[index].trk]--;
  try_free(err_expect[index].trk);
endfunction

function automatic longint event_due(input int index);
  return err_expect[index].at + ((err_expect[index].code == ERR_AXI_BRESP) ? 3 : 2);
endfunction

function automatic void on_err_event(input lgn_err_evt_t evt);
  logic found;
  int   others;
  found = 1'b0;
  note($sformatf("error event %s info %h extra %0d", evt.code.name(), evt.info, evt.extra));
  cover_err_events++;
  foreach (err_expect[index]) begin
    if (!err_expect[index].seen && err_expect[index].code == evt.code &&
        err_expect[index].info == evt.info) begin
      mark_event_seen(index);
      found = 1'b1;
      break;
    end
  end
  if (!found) fail($sformatf("error event %s info %h not expected", evt.code.name(), evt.info));
  others = evt.extra;
  foreach (err_expect[index]) begin
    if (others > 0 && !err_expect[index].seen && event_due(index) == cycle) begin
      mark_event_seen(index);
      cover_extra_events++;
      others--;
    end
  end
  foreach (err_expect[index]) begin
    if (others > 0 && !err_expect[index].seen) begin
      mark_event_seen(index);
      cover_extra_events++;
      others--;
    end
  end
  if (others > 0)
    fail($sformatf(
         "error event %s info %h counts %0d further events, %0d more than are owed",
         evt.code.name(),
         evt.info,
         evt.extra,
         others
         ));
endfunction

// PERIODIC CHECKS
function automatic void check_deadlines();
  for (int t = 0; t < trackers; t++) begin
    if (state[t] == ST_FREE || wake_by[t] == 0 || cycle < wake_by[t]) continue;
    fail($sformatf("%s in state %s not woken within %0d cycles", who(t), state[t].name(), WAKE_BOUND
         ));
    wake_by[t] = 0;
  end
  foreach (err_expect[index]) begin
    if (!err_expect[index].seen && cycle == err_expect[index].at + EVENT_BOUND)
      fail($sformatf(
           "error event %s info %h not seen within %0d cycles",
           err_expect[index].code.name(),
           err_expect[index].info,
           EVENT_BOUND
           ));
  end
endfunction

// Flags for maintenance: an allocation in flight, and a write-back chosen or outstanding.
// Each may lag its cause by a cycle and its end by three, and an allocation ends at the
// outcome of its install op. A write without allocation may or may not count as pending.
function automatic void check_maint_flags(input logic [TRACKERS-1:0] alloc_flags,
                                          input logic [TRACKERS-1:0] write_flags);
  logic settled;
  logic recent;
  for (int t = 0; t < trackers; t++) begin
    settled = state[t] != ST_FREE && cycle > outcome_at[t] + 1;
    recent  = cycle - alloc_end_at[t] <= 3;
    if (alloc_busy[t] && settled && !alloc_flags[t])
      fail($sformatf("%s has an allocation in flight but no busy flag", who(t)));
    if (alloc_flags[t] && !alloc_busy[t] && !recent && !(state[t] == ST_MISS && !settled))
      fail($sformatf("%s shows an allocation in flight in state %s", who(t), state[t].name()));
    recent = cycle - wb_done_at[t] <= 3 || cycle - direct_done_at[t] <= 3;
    if (wb_need[t] && !wb_done[t] && settled && !write_flags[t])
      fail($sformatf("%s has a write-back pending but no pending flag", who(t)));
    if (write_flags[t] && !recent && !(state[t] != ST_FREE && !settled) &&
        !(state[t] != ST_FREE && wb_need[t] && !wb_done[t]) &&
        !(state[t] != ST_FREE && direct_write[t] && !direct_done[t]))
      fail($sformatf("%s shows a memory write pending in state %s", who(t), state[t].name()));
  end
endfunction

function automatic int count_class(input logic cls);
  int count;
  count = 0;
  for (int t = 0; t < trackers; t++) if (state[t] != ST_FREE && attr[t].cls == cls) count++;
  return count;
endfunction

function automatic void dump_state();
  for (int t = 0; t < trackers; t++) begin
    if (state[t] == ST_FREE) continue;
    $display("DUMP %s state %s way %0d link %0d entry %0d done %0d fill %0d%0d%0d wb %0d%0d%0d%0d",
             who(t), state[t].name(), way[t], link[t], has_entry[t], completed[t], fill_need[t],
             fill_issued[t], fill_done[t], wb_need[t], vic_captured[t], wb_issued[t], wb_done[t]);
  end
endfunction
