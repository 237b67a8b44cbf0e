// Tracker pool accounting, owed credits, reservations and grants of one slice.
module lgn_ingress_credit
  import lgn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk_i,
    input logic rst_ni,

    // TRACKER USE
    input logic [TRK_W:0] trk_ing_busy_read_i,
    input logic [TRK_W:0] trk_ing_busy_write_i,
    input logic [TRK_W:0] trk_ing_busy_maint_i,
    input logic           alloc_valid_i,
    input logic           alloc_pool_i,          // the tracker did not come from a reservation
    input logic           alloc_maint_i,
    input logic           alloc_cls_i,

    // REQUEST
    input logic              req_valid_i,
    input logic [PORT_W-1:0] req_port_i,
    input logic              req_cls_i,
    input logic              req_credited_i,
    input logic              req_legal_i,     // opcode, range, partition and count are fine
    input logic              free_any_i,

    // CLAIMS FROM THE PORT HANDSHAKES
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_i,

    // STATE SEEN BY THE REQUEST PATH
    output logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] owed_sat_o,
    output logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] rsv_claimed_o,
    output logic [NUM_CLASSES-1:0]                  owed_any_o,
    output logic [NUM_CLASSES-1:0]                  admit_ok_o,
    output logic                                    maint_ok_o,

    // GRANTS AND TIMEOUTS
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] ing_dist_grant_o,
    output logic                                  timeout_valid_o,
    output logic [   PORT_W-1:0]                  timeout_port_o,
    output logic                                  timeout_cls_o
);

  localparam int unsigned NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned RSV_W = TRK_W + 1;
  localparam int unsigned PULSE_DELAY = 2;  // grant decision to the pulse at the port
  localparam int unsigned CLAIM_DELAY = 1;  // handshake at the port to its claim here
  localparam int unsigned DUE_AGE = RSV_TIMEOUT + PULSE_DELAY + CLAIM_DELAY;
  localparam int unsigned TIMER_W = $clog2(DUE_AGE + 1);
  // Credited headers of one port between its handshake and the ingress: the distributor's
  // port queue and the slice register or the ingress header register.
  localparam int unsigned CLAIM_DEPTH = DIST_PORT_DEPTH + 1;
  localparam int unsigned CLAIM_COUNT_W = $clog2(CLAIM_DEPTH + 1);
  localparam int unsigned SPARE_W = TRK_W + 4;  // signed
  localparam int unsigned MAX_STEP = 4;  // largest threshold the request path asks for
  localparam logic [OWED_W-1:0] OWED_LIMIT = OWED_W'(OWED_MAX);

  typedef enum logic [1:0] {
    POOL_READ  = 2'd0,
    POOL_WRITE = 2'd1,
    POOL_MAINT = 2'd2
  } pool_e;

  localparam int unsigned NUM_POOLS = 3;
  localparam int unsigned NUM_SLOTS = TRACKERS;  // a reservation always holds a tracker
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);

  // CREDIT STATE
  logic [NUM_PAIRS-1:0][OWED_W-1:0] owed_q;
  logic [NUM_PAIRS-1:0][RSV_W-1:0] rsv_q;
  logic [NUM_CLASSES-1:0][RSV_W-1:0] rsv_total_q;

  // POOL STATE
  logic [NUM_POOLS-1:0] alloc_take_q;  // last allocation takes a tracker the pool could have
  logic [NUM_POOLS-1:0] fire_take_q;  // the same for the last grant
  logic [NUM_POOLS-1:0][MAX_STEP:1] spare_ge_q;

  // THIS CYCLE
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] port_req;
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] port_gnt;
  logic [NUM_CLASSES-1:0][PORT_W-1:0] port_gnt_idx;
  logic [NUM_CLASSES-1:0] class_eligible;
  logic class_ptr_q;
  logic fire_cls;
  logic [NUM_PAIRS-1:0] fire_gnt;
  logic fire;
  logic [NUM_PAIRS-1:0] req_hit;
  logic [NUM_PAIRS-1:0] rsv_any;
  logic [NUM_PAIRS-1:0] retry_when;
  logic [NUM_PAIRS-1:0] retry;
  logic [NUM_PAIRS-1:0] cancel;
  logic [NUM_PAIRS-1:0] expire;
  logic [NUM_PAIRS-1:0] consume;
  logic [NUM_PAIRS-1:0] claim;
  logic [NUM_PAIRS-1:0] take;
  logic [NUM_POOLS-1:0] step_ok;
  logic [NUM_POOLS-1:0] step_ok_after_fire;
  logic [NUM_POOLS-1:0][2:0] step_base;

  // POOL SPARE
  // The spare counts are computed a cycle ahead from tracker counts that lack the
  // allocation and the reservation of the previous cycle. Each of these is then taken off
  // the reserve of its own pool while the counts show that reserve short, and off the
  // trackers that no reserve needs otherwise. Every pool, the grant included, therefore
  // sees the same trackers, and the view misses only those freed since the counts.
  logic signed [SPARE_W-1:0] used_read;
  logic signed [SPARE_W-1:0] used_write;
  logic signed [SPARE_W-1:0] used_maint;
  logic signed [SPARE_W-1:0] need_read;
  logic signed [SPARE_W-1:0] need_write;
  logic signed [SPARE_W-1:0] need_maint;
  logic signed [SPARE_W-1:0] pool_free;
  logic signed [SPARE_W-1:0] spare[NUM_POOLS];

  always_comb begin
    used_read = SPARE_W'(trk_ing_busy_read_i);
    used_write = SPARE_W'(trk_ing_busy_write_i);
    used_maint = SPARE_W'(trk_ing_busy_maint_i);
    pool_free = SPARE_W'(TRACKERS) - used_read - used_write - used_maint -
        SPARE_W'(rsv_total_q[CLS_READ]) - SPARE_W'(rsv_total_q[CLS_WRITE]);
    need_read = SPARE_W'(CLASS_RESERVE) - used_read - SPARE_W'(rsv_total_q[CLS_READ]);
    need_write = SPARE_W'(CLASS_RESERVE) - used_write - SPARE_W'(rsv_total_q[CLS_WRITE]);
    need_maint = SPARE_W'(MAINT_RESERVE) - used_maint;
    if (need_read < 0) need_read = '0;
    if (need_write < 0) need_write = '0;
    if (need_maint < 0) need_maint = '0;
    spare[POOL_READ]  = pool_free - need_write - need_maint;
    spare[POOL_WRITE] = pool_free - need_read - need_maint;
    spare[POOL_MAINT] = pool_free - need_read - need_write;
  end

  // Whether an allocation or grant into one pool leaves another pool's spare as it is
  logic [NUM_POOLS-1:0] short_one;
  logic [NUM_POOLS-1:0] short_two;
  logic [NUM_POOLS-1:0][NUM_POOLS-1:0] keep_one;  // [into][seen by]
  logic [NUM_POOLS-1:0][NUM_POOLS-1:0] keep_two;
  pool_e alloc_into;
  pool_e fire_into;

  assign short_one = {need_maint >= 1, need_write >= 1, need_read >= 1};
  assign short_two = {need_maint >= 2, need_write >= 2, need_read >= 2};

  always_comb begin
    for (int into = 0; into < NUM_POOLS; into++) begin
      for (int seen = 0; seen < NUM_POOLS; seen++) begin
        keep_one[into][seen] = (into != seen) && short_one[into];
        keep_two[into][seen] = (into != seen) && short_two[into];
      end
    end
  end

  // The allocation and the grant arrive late, so they only select
  assign alloc_into = alloc_maint_i ? POOL_MAINT : alloc_cls_i ? POOL_WRITE : POOL_READ;
  assign fire_into  = fire_cls ? POOL_WRITE : POOL_READ;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_take_q <= '0;
      fire_take_q  <= '0;
    end else begin
      for (int seen = 0; seen < NUM_POOLS; seen++) begin
        alloc_take_q[seen] <= alloc_valid_i && alloc_pool_i && !keep_one[alloc_into][seen];
        fire_take_q[seen] <= fire && !((alloc_valid_i && alloc_pool_i && alloc_into == fire_into) ?
            keep_two[fire_into][seen] : keep_one[fire_into][seen]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_ge_q <= '0;
    end else begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        for (int step = 1; step <= MAX_STEP; step++) begin
          spare_ge_q[pool][step] <= $signed(spare[pool]) >= $signed(SPARE_W'(step));
        end
      end
    end
  end

  always_comb begin
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      step_base[pool] = 3'(alloc_take_q[pool]) + 3'(fire_take_q[pool]) + 3'd1;
    end
  end

  always_comb begin
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      step_ok[pool] = spare_ge_q[pool][step_base[pool]];
    end
  end

  always_comb begin
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      step_ok_after_fire[pool] = spare_ge_q[pool][step_base[pool]+3'(fire)];
    end
  end

  assign admit_ok_o[CLS_READ] = step_ok_after_fire[POOL_READ];
  assign admit_ok_o[CLS_WRITE] = step_ok_after_fire[POOL_WRITE];
  assign maint_ok_o = step_ok_after_fire[POOL_MAINT];

  // RESERVATION
  // One owed (port, class) per cycle gets a reservation and its grant. Each class has its
  // own round-robin over ports, and the class pointer alternates when both classes can be
  // granted, so that one class never lets a port of the other be overtaken without bound.
  logic slot_free_any;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_req[cls][port] = (owed_q[port*NUM_CLASSES+cls] != '0) && slot_free_any &&
            step_ok[(cls == int'(CLS_READ)) ? POOL_READ : POOL_WRITE];
      end
    end
  end

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_fire
    lgn_rr_arb #(
        .NUM(NUM_PORTS)
    ) u_fire_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (port_req[cls]),
        .advance_i  (fire && (fire_cls == cls[0])),
        .gnt_o      (port_gnt[cls]),
        .gnt_idx_o  (port_gnt_idx[cls]),
        .gnt_valid_o(class_eligible[cls])
    );
  end

  assign fire = |class_eligible;
  assign fire_cls = (&class_eligible) ? class_ptr_q : class_eligible[CLS_WRITE];

  always_comb begin
    fire_gnt = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      fire_gnt[port*NUM_CLASSES+int'(fire_cls)] = port_gnt[fire_cls][port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_ptr_q <= CLS_READ;
    end else if (fire) begin
      class_ptr_q <= !fire_cls;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_dist_grant_o <= '0;
    end else begin
      ing_dist_grant_o <= fire_gnt;
    end
  end

  // CLAIMS
  // A credited header claims the oldest unclaimed reservation of its pair one cycle after
  // its handshake. A reservation can be claimed from the cycle after its pulse, so the
  // grant vector is registered once more for the count of claimable ones. The result of
  // every claim waits in its pair's queue for the request, which arrives later.
  logic [NUM_PAIRS-1:0]                    pulse_q;  // the port sees the grant this cycle
  logic [NUM_PAIRS-1:0][        RSV_W-1:0] open_q;  // claimable and unclaimed
  logic [NUM_PAIRS-1:0][        RSV_W-1:0] issued_q;  // grant order, modulo 2^RSV_W
  logic [NUM_PAIRS-1:0][        RSV_W-1:0] taken_q;  // claimed or timed out
  logic [NUM_PAIRS-1:0][  CLAIM_DEPTH-1:0] claim_result_q;  // entry 0 is the head
  logic [NUM_PAIRS-1:0][CLAIM_COUNT_W-1:0] claim_count_q;
  logic [NUM_PAIRS-1:0]                    claim_pop;
  logic [NUM_PAIRS-1:0]                    take_ok;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      claim[pair] = claim_i[pair/NUM_CLASSES][pair%NUM_CLASSES];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= '0;
    end else begin
      pulse_q <= ing_dist_grant_o;
    end
  end

  // TIMEOUTS
  // Every reservation has a slot with its pair, its place in the pair's grant order and the
  // cycle of its grant decision, until it is claimed or times out. A slot falls due
  // DUE_AGE cycles after the grant, the first cycle whose claim comes from a handshake
  // RSV_TIMEOUT cycles or more after the pulse. Grants come one a cycle, so at most one slot
  // falls due in a cycle, and it is found a cycle ahead and returned without a condition.
  // The due slot is the oldest unclaimed one of its pair, and a claim of that pair in the
  // same cycle takes the next one.
  logic [NUM_SLOTS-1:0]              slot_valid_q;
  logic [NUM_SLOTS-1:0][ PAIR_W-1:0] slot_pair_q;
  logic [NUM_SLOTS-1:0][  RSV_W-1:0] slot_order_q;
  logic [NUM_SLOTS-1:0][TIMER_W-1:0] slot_stamp_q;
  logic [  TIMER_W-1:0]              now_q;
  logic                              due_valid_q;
  logic [NUM_SLOTS-1:0]              due_slot_q;
  logic [   PAIR_W-1:0]              due_pair_q;

  logic [NUM_PAIRS-1:0][  RSV_W-1:0] target_order;  // the slot that a claim takes
  logic [NUM_SLOTS-1:0]              slot_target;
  logic [NUM_SLOTS-1:0]              slot_use;
  logic [NUM_SLOTS-1:0]              slot_expire;
  logic [NUM_SLOTS-1:0]              slot_match;
  logic [NUM_SLOTS-1:0]              slot_new;
  logic [   SLOT_W-1:0]              new_slot;
  logic [  TIMER_W-1:0]              due_stamp;
  logic [   PAIR_W-1:0]              match_pair;
  logic                              match_any;
  logic [   PAIR_W-1:0]              fire_pair;
  logic [   PAIR_W-1:0]              use_pair;

  assign fire_pair = {port_gnt_idx[fire_cls], fire_cls};
  assign use_pair  = {req_port_i, req_cls_i};

  always_comb begin
    expire = '0;
    expire[due_pair_q] = due_valid_q;
  end

  // The open counts are flops, so only the late claim bit selects here.
  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      take_ok[pair] = expire[pair] ? (open_q[pair] >= RSV_W'(2)) : (open_q[pair] != '0);
      take[pair] = claim[pair] && take_ok[pair];
    end
  end

  // REQUEST OUTCOME PER PAIR
  // The ingress decides the same outcome for its responses. Here each pair works out from
  // its own state what a request of its own would do, and the request only selects it.
  // A credited request uses a reservation whenever it has one, also when it gets ERROR.
  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      rsv_any[pair] = (claim_count_q[pair] != '0) && claim_result_q[pair][0];
      retry_when[pair] = req_credited_i ? (rsv_any[pair] && !free_any_i) :
          (!free_any_i || owed_any_o[pair%NUM_CLASSES] || !admit_ok_o[pair%NUM_CLASSES]);
      req_hit[pair] = req_valid_i && (PAIR_W'(pair) == use_pair);
      consume[pair] = req_hit[pair] && req_credited_i && rsv_any[pair];
      cancel[pair] = req_hit[pair] && req_credited_i && !rsv_any[pair];
      retry[pair] = req_hit[pair] && req_legal_i && retry_when[pair];
      claim_pop[pair] = req_hit[pair] && req_credited_i && (claim_count_q[pair] != '0);
    end
  end

  // Claim queues
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_claim
    logic [CLAIM_COUNT_W-1:0] kept;
    logic [  CLAIM_DEPTH-1:0] result_next;

    assign kept = claim_count_q[pair] - CLAIM_COUNT_W'(claim_pop[pair]);

    always_comb begin
      result_next = claim_pop[pair] ? (claim_result_q[pair] >> 1) : claim_result_q[pair];
      for (int entry = 0; entry < CLAIM_DEPTH; entry++) begin
        if (claim[pair] && (kept == CLAIM_COUNT_W'(entry))) begin
          result_next[entry] = take_ok[pair];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_count_q[pair]  <= '0;
        claim_result_q[pair] <= '0;
      end else if (claim[pair] || claim_pop[pair]) begin
        claim_count_q[pair]  <= kept + CLAIM_COUNT_W'(claim[pair]);
        claim_result_q[pair] <= result_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[pair] <= '0;
      end else if (pulse_q[pair] || take[pair] || expire[pair]) begin
        open_q[pair] <= open_q[pair] + RSV_W'(pulse_q[pair]) - RSV_W'(take[pair]) -
            RSV_W'(expire[pair]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_q[pair] <= '0;
      end else if (take[pair] || expire[pair]) begin
        taken_q[pair] <= taken_q[pair] + RSV_W'(take[pair]) + RSV_W'(expire[pair]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q[pair] <= '0;
      end else if (fire_gnt[pair]) begin
        issued_q[pair] <= issued_q[pair] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Most cycles hold no reservation. The slot scans below are then skipped, and their
  // results are zero in that case anyway.
  assign slot_free_any = slot_valid_q != '1;

  always_comb begin
    new_slot = '0;
    if (slot_valid_q != '0) begin
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_valid_q[slot]) begin
          new_slot = SLOT_W'(slot);
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_new[slot] = fire && (new_slot == SLOT_W'(slot));
    end
  end

  assign due_stamp = now_q - TIMER_W'(DUE_AGE - 1);

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      target_order[pair] = taken_q[pair] + RSV_W'(expire[pair]);
    end
  end

  always_comb begin
    slot_target = '0;
    slot_use = '0;
    slot_match = '0;
    match_pair = '0;
    if (slot_valid_q != '0) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_target[slot] = slot_valid_q[slot] &&
            (slot_order_q[slot] == target_order[slot_pair_q[slot]]);
        slot_use[slot] = slot_target[slot] && take[slot_pair_q[slot]];
        slot_match[slot] = slot_valid_q[slot] && (slot_stamp_q[slot] == due_stamp);
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_match[slot]) match_pair |= slot_pair_q[slot];
      end
    end
  end

  assign match_any   = slot_match != '0;
  assign slot_expire = due_valid_q ? due_slot_q : '0;

  // A slot claimed in the cycle before it falls due is not due.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= 1'b0;
    end else begin
      due_valid_q <= match_any && !take[match_pair];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_slot_q <= '0;
      due_pair_q <= '0;
    end else if (match_any) begin
      due_slot_q <= slot_match;
      due_pair_q <= match_pair;
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (slot_new[slot] || slot_use[slot] || slot_expire[slot]) begin
        slot_valid_q[slot] <= slot_new[slot];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_pair_q[slot]  <= '0;
        slot_order_q[slot] <= '0;
        slot_stamp_q[slot] <= '0;
      end else if (slot_new[slot]) begin
        slot_pair_q[slot]  <= fire_pair;
        slot_order_q[slot] <= issued_q[fire_pair];
        slot_stamp_q[slot] <= now_q;
      end
    end
  end

  assign timeout_valid_o = due_valid_q;
  assign timeout_port_o  = due_pair_q[PAIR_W-1:1];
  assign timeout_cls_o   = due_pair_q[0];

  // COUNTS
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    logic owed_inc;
    logic owed_cancel;
    logic [OWED_W-1:0] owed_next;
    logic [RSV_W-1:0] rsv_next;

    assign owed_inc = retry[pair] && (owed_q[pair] != OWED_LIMIT);
    assign owed_cancel = cancel[pair] && (owed_q[pair] > OWED_W'(fire_gnt[pair]));

    always_comb begin
      owed_next = owed_q[pair] + OWED_W'(owed_inc) - OWED_W'(fire_gnt[pair]) - OWED_W'(owed_cancel);
      rsv_next = rsv_q[pair] + RSV_W'(fire_gnt[pair]) - RSV_W'(consume[pair]) -
          RSV_W'(expire[pair]);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[pair] <= '0;
      end else if (owed_inc || owed_cancel || fire_gnt[pair]) begin
        owed_q[pair] <= owed_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsv_q[pair] <= '0;
      end else if (fire_gnt[pair] || consume[pair] || expire[pair]) begin
        rsv_q[pair] <= rsv_next;
      end
    end

    assign owed_sat_o[pair/NUM_CLASSES][pair%NUM_CLASSES] = owed_q[pair] == OWED_LIMIT;
    assign rsv_claimed_o[pair/NUM_CLASSES][pair%NUM_CLASSES] = rsv_any[pair];
  end

  // The use and the timeout of a reservation depend on the request of this cycle, which
  // arrives late, so they only select among totals computed ahead from the grant.
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    logic             add;
    logic             used;
    logic             expired;
    logic [RSV_W-1:0] total_add;
    logic [RSV_W-1:0] total_less_one;
    logic [RSV_W-1:0] total_less_two;

    always_comb begin
      add = 1'b0;
      expired = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        add |= fire_gnt[port*NUM_CLASSES+cls];
        expired |= expire[port*NUM_CLASSES+cls];
      end
    end

    always_comb begin
      used = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        used |= consume[port*NUM_CLASSES+cls];
      end
    end
    assign total_add = rsv_total_q[cls] + RSV_W'(add);
    assign total_less_one = total_add - RSV_W'(1);
    assign total_less_two = total_add - RSV_W'(2);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsv_total_q[cls] <= '0;
      end else if (add || used || expired) begin
        rsv_total_q[cls] <= (used && expired) ? total_less_two :
            (used || expired) ? total_less_one : total_add;
      end
    end

    always_comb begin
      owed_any_o[cls] = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        owed_any_o[cls] |= owed_q[port*NUM_CLASSES+cls] != '0;
      end
    end
  end

  // The arbiter index duplicates the grant vector.
  logic unused_fire_idx;
  assign unused_fire_idx = ^port_gnt_idx;

endmodule
