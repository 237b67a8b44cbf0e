// Testbench of the line buffer against a per-tracker model of the request and victim lines.
module tb_line_buffer
  import lgn_pkg::*;
#(
    parameter int unsigned SETS = 16  // taken by the runner, unused by the line buffer
);

  localparam int unsigned USED_TRK = 16;
  localparam int unsigned SEED = 3;
  localparam int unsigned RESET_TRK = 5;
  localparam int unsigned UNWRITTEN_TRK = 9;
  localparam int unsigned PRIORITY_TRK = 12;
  localparam longint unsigned CYCLE_LIMIT = 100_000;  // a random run takes about 35,000

  typedef enum int {
    P_FREE,
    P_INGRESS,
    P_FILL,
    P_READY,
    P_VIC,
    P_VREADY
  } phase_e;

  typedef logic [WORDS_PER_BEAT-1:0][WORD_W-1:0] beat_data_t;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  logic                          ing_lbuf_alloc_valid_i;
  logic              [TRK_W-1:0] ing_lbuf_alloc_trk_i;
  logic                          ing_lbuf_wr_valid_i;
  lgn_lbuf_wr_t                  ing_lbuf_wr_i;
  logic                          axi_lbuf_fill_valid_i;
  logic                          lbuf_axi_fill_ready_o;
  lgn_fill_beat_t                axi_lbuf_fill_i;
  logic                          lbuf_trk_fill_done_valid_o;
  lgn_mem_done_t                 lbuf_trk_fill_done_o;
  logic                          da_lbuf_vic_valid_i;
  lgn_vic_beat_t                 da_lbuf_vic_i;
  logic                          lbuf_trk_vic_done_valid_o;
  logic              [TRK_W-1:0] lbuf_trk_vic_done_trk_o;
  logic                          da_lbuf_rd_valid_i;
  logic                          lbuf_da_rd_ready_o;
  lgn_lbuf_rd_t                  da_lbuf_rd_i;
  logic                          lbuf_da_rd_valid_o;
  lgn_lbuf_beat_t                lbuf_da_rd_o;
  logic                          axi_lbuf_rd_valid_i;
  logic                          lbuf_axi_rd_ready_o;
  lgn_lbuf_rd_t                  axi_lbuf_rd_i;
  logic                          lbuf_axi_rd_valid_o;
  logic                          axi_lbuf_rd_ready_i;
  lgn_lbuf_beat_t                lbuf_axi_rd_o;
  logic                          trk_lbuf_rsp_valid_i;
  logic                          lbuf_trk_rsp_ready_o;
  lgn_lbuf_rsp_req_t             trk_lbuf_rsp_i;
  logic                          lbuf_rsp_valid_o;
  logic                          rsp_lbuf_ready_i;
  lgn_slice_rsp_t                lbuf_rsp_o;
  logic                          lbuf_trk_rsp_done_valid_o;
  logic              [TRK_W-1:0] lbuf_trk_rsp_done_trk_o;
  lgn_err_evt_t                  lbuf_err_o;
  lgn_err_evt_t                  lbuf_ce_err_o;

  lgn_line_buffer #() u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .ing_lbuf_alloc_valid_i    (ing_lbuf_alloc_valid_i),
      .ing_lbuf_alloc_trk_i      (ing_lbuf_alloc_trk_i),
      .ing_lbuf_wr_valid_i       (ing_lbuf_wr_valid_i),
      .ing_lbuf_wr_i             (ing_lbuf_wr_i),
      .axi_lbuf_fill_valid_i     (axi_lbuf_fill_valid_i),
      .lbuf_axi_fill_ready_o     (lbuf_axi_fill_ready_o),
      .axi_lbuf_fill_i           (axi_lbuf_fill_i),
      .lbuf_trk_fill_done_valid_o(lbuf_trk_fill_done_valid_o),
      .lbuf_trk_fill_done_o      (lbuf_trk_fill_done_o),
      .da_lbuf_vic_valid_i       (da_lbuf_vic_valid_i),
      .da_lbuf_vic_i             (da_lbuf_vic_i),
      .lbuf_trk_vic_done_valid_o (lbuf_trk_vic_done_valid_o),
      .lbuf_trk_vic_done_trk_o   (lbuf_trk_vic_done_trk_o),
      .da_lbuf_rd_valid_i        (da_lbuf_rd_valid_i),
      .lbuf_da_rd_ready_o        (lbuf_da_rd_ready_o),
      .da_lbuf_rd_i              (da_lbuf_rd_i),
      .lbuf_da_rd_valid_o        (lbuf_da_rd_valid_o),
      .lbuf_da_rd_o              (lbuf_da_rd_o),
      .axi_lbuf_rd_valid_i       (axi_lbuf_rd_valid_i),
      .lbuf_axi_rd_ready_o       (lbuf_axi_rd_ready_o),
      .axi_lbuf_rd_i             (axi_lbuf_rd_i),
      .lbuf_axi_rd_valid_o       (lbuf_axi_rd_valid_o),
      .axi_lbuf_rd_ready_i       (axi_lbuf_rd_ready_i),
      .lbuf_axi_rd_o             (lbuf_axi_rd_o),
      .trk_lbuf_rsp_valid_i      (trk_lbuf_rsp_valid_i),
      .lbuf_trk_rsp_ready_o      (lbuf_trk_rsp_ready_o),
      .trk_lbuf_rsp_i            (trk_lbuf_rsp_i),
      .lbuf_rsp_valid_o          (lbuf_rsp_valid_o),
      .rsp_lbuf_ready_i          (rsp_lbuf_ready_i),
      .lbuf_rsp_o                (lbuf_rsp_o),
      .lbuf_trk_rsp_done_valid_o (lbuf_trk_rsp_done_valid_o),
      .lbuf_trk_rsp_done_trk_o   (lbuf_trk_rsp_done_trk_o),
      .lbuf_err_o                (lbuf_err_o),
      .lbuf_ce_err_o             (lbuf_ce_err_o)
  );

  // MODEL
  phase_e                   phase      [USED_TRK];
  int unsigned              outstanding[USED_TRK];
  int unsigned              reads_done [USED_TRK];
  beat_data_t               ing_data   [USED_TRK]                    [NUM_BEATS];
  logic        [STRB_W-1:0] ing_strb   [USED_TRK]                    [NUM_BEATS];
  logic                     ing_poison [USED_TRK]                    [NUM_BEATS];
  logic                     ing_flag   [USED_TRK]                    [NUM_BEATS];
  beat_data_t               fill_data  [USED_TRK]                    [NUM_BEATS];
  logic                     fill_poison[USED_TRK]                    [NUM_BEATS];
  logic                     fill_err   [USED_TRK]                    [NUM_BEATS];
  beat_data_t               vic_data   [USED_TRK]                    [NUM_BEATS];
  logic                     vic_poison [USED_TRK]                    [NUM_BEATS];
  logic                     vic_sent   [USED_TRK]                    [NUM_BEATS];
  logic                     flipped    [USED_TRK];
  int                       flip_word  [USED_TRK]                    [NUM_BEATS];  // -1 when none
  logic                     flip_double[USED_TRK]                    [NUM_BEATS];

  // Error events keyed by {code, info}: expected from the reads, and seen at the output
  int unsigned              err_exp    [logic      [ERR_INFO_W+4:0]];
  int unsigned              err_seen   [logic      [ERR_INFO_W+4:0]];

  typedef struct {
    int unsigned  trk;
    lgn_lb_kind_e src;
    int unsigned  beat;
  } read_t;

  typedef struct {
    int unsigned owner;
    int unsigned holder;
    lgn_lb_kind_e src;
    int unsigned beat;
    logic last;
    logic [PORT_W-1:0] port;
    logic [RID_W-1:0] rid;
  } rsp_beat_t;

  // Ingress jobs: alloc, then the written beats
  typedef struct {
    int unsigned trk;
    logic alloc;
    logic write;
    int unsigned beat;
  } ing_job_t;

  ing_job_t ing_jobs[$];
  lgn_fill_beat_t fill_queue[$];
  read_t da_exp[$];
  read_t axi_exp[$];
  rsp_beat_t rsp_exp[$];
  read_t da_req_q;
  logic da_req_valid_q;
  read_t axi_req_q;
  logic axi_req_valid_q;
  lgn_lbuf_rsp_req_t rsp_req_q;
  logic rsp_req_valid_q;
  logic fill_valid_q;
  lgn_fill_beat_t fill_q;

  longint unsigned cycle;
  int unsigned errors;
  int unsigned beats_checked;
  int unsigned fills_done;
  int unsigned vics_done;
  int unsigned rsps_done;
  int unsigned ce_events;
  int unsigned ue_events;
  int unsigned ce_extra;  // events counted in extra, whose info is not sent
  int unsigned ue_extra;
  logic allow_flips;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL @%0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return $urandom % limit;
  endfunction

  function automatic beat_data_t rand_beat();
    beat_data_t value;
    for (int word = 0; word < WORDS_PER_BEAT; word++) value[word] = {$urandom, $urandom};
    return value;
  endfunction

  // Expected contents of one beat
  function automatic lgn_lbuf_beat_t expected(input int unsigned trk, input lgn_lb_kind_e src,
                                              input int unsigned beat);
    lgn_lbuf_beat_t value;
    value = '0;
    if (src == LB_VIC) begin
      value.data   = vic_data[trk][beat];
      value.strb   = '1;
      value.poison = {WORDS_PER_BEAT{vic_poison[trk][beat]}};
      return value;
    end
    value.strb = ing_flag[trk][beat] ? ing_strb[trk][beat] : '0;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] strobes;
      strobes = value.strb[word*8+:8];
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        value.data[word*WORD_W+byte_index*8+:8] = strobes[byte_index] ?
            ing_data[trk][beat][word][byte_index*8+:8] :
            fill_data[trk][beat][word][byte_index*8+:8];
      end
      if ((|strobes && ing_poison[trk][beat]) ||
          (!(&strobes) && (fill_poison[trk][beat] || fill_err[trk][beat]))) begin
        value.poison[word] = 1'b1;
      end
    end
    return value;
  endfunction

  function automatic void check_beat(input string port, input lgn_lbuf_beat_t got,
                                     input int unsigned trk, input lgn_lb_kind_e src,
                                     input int unsigned beat);
    lgn_lbuf_beat_t exp;
    exp = expected(trk, src, beat);
    beats_checked++;
    if (src == LB_VIC && flip_word[trk][beat] >= 0) begin
      int word;
      logic [ERR_INFO_W-1:0] info;
      logic [ERR_INFO_W+4:0] key;
      word = flip_word[trk][beat];
      info = ERR_INFO_W'(trk) | (ERR_INFO_W'(1) << 6) | (ERR_INFO_W'(beat) << 7) |
          (ERR_INFO_W'(word) << 8);
      key = {flip_double[trk][beat] ? ERR_LBUF_UE : ERR_LBUF_CE, info};
      if (err_exp.exists(key)) err_exp[key]++;
      else err_exp[key] = 1;
      // An uncorrectable word poisons its beat, and a strobe word its strobes as well
      if (flip_double[trk][beat]) begin
        if (word < WORDS_PER_BEAT) begin
          exp.poison[word] = 1'b1;
          exp.data[word*WORD_W+:WORD_W] = got.data[word*WORD_W+:WORD_W];
        end else begin
          exp.poison = '1;
          exp.strb   = got.strb;
        end
      end
    end
    if (port == "rsp") begin
      got.poison = (|got.poison == |exp.poison) ? exp.poison : ~exp.poison;
    end
    if (got.data != exp.data || got.strb != exp.strb || got.poison != exp.poison) begin
      fail($sformatf(
           "%s trk %0d src %0d beat %0d: poison %0b/%0b strb %h/%h data %s",
           port,
           trk,
           src,
           beat,
           got.poison,
           exp.poison,
           got.strb,
           exp.strb,
           got.data == exp.data ? "ok" : "differs"
           ));
    end
    outstanding[trk]--;
    reads_done[trk]++;
  endfunction

  function automatic int pick_trk(input phase_e want);
    int start;
    start = int'(rand_below(USED_TRK));
    for (int i = 0; i < int'(USED_TRK); i++) begin
      int trk;
      trk = (start + i) % int'(USED_TRK);
      if (phase[trk] == want) return trk;
    end
    return -1;
  endfunction

  function automatic int pick_readable(output lgn_lb_kind_e src);
    int start;
    start = int'(rand_below(USED_TRK));
    for (int i = 0; i < int'(USED_TRK); i++) begin
      int trk;
      trk = (start + i) % int'(USED_TRK);
      if (phase[trk] == P_READY || phase[trk] == P_VIC) begin
        src = LB_REQ;
        return trk;
      end
      if (phase[trk] == P_VREADY) begin
        src = (rand_below(2) == 0) ? LB_REQ : LB_VIC;
        return trk;
      end
    end
    return -1;
  endfunction

  task automatic step();
    @(negedge clk_i);
    cycle++;

    // INGRESS
    ing_lbuf_alloc_valid_i = 1'b0;
    ing_lbuf_alloc_trk_i = '0;
    ing_lbuf_wr_valid_i = 1'b0;
    ing_lbuf_wr_i = '0;
    if (ing_jobs.size() == 0 && rand_below(100) < 30) begin
      int trk;
      trk = pick_trk(P_FREE);
      if (trk >= 0) begin
        ing_job_t job;
        logic together;
        phase[trk] = P_INGRESS;
        together   = rand_below(4) == 0;
        for (int beat = 0; beat < NUM_BEATS; beat++) begin
          ing_flag[trk][beat] = rand_below(3) != 0;
          ing_data[trk][beat] = rand_beat();
          ing_strb[trk][beat] = (rand_below(4) == 0) ? '1 : {$urandom};
          ing_poison[trk][beat] = rand_below(20) == 0;
          fill_data[trk][beat] = rand_beat();
          fill_poison[trk][beat] = rand_below(20) == 0;
          fill_err[trk][beat] = rand_below(30) == 0;
          vic_data[trk][beat] = rand_beat();
          vic_poison[trk][beat] = rand_below(20) == 0;
          vic_sent[trk][beat] = 1'b0;
        end
        reads_done[trk] = 0;
        flipped[trk] = 1'b0;
        job.trk = trk;
        job.alloc = 1'b1;
        job.write = together && ing_flag[trk][0];
        job.beat = 0;
        ing_jobs.push_back(job);
        for (int beat = 0; beat < NUM_BEATS; beat++) begin
          if (ing_flag[trk][beat] && !(beat == 0 && job.write)) begin
            job.alloc = 1'b0;
            job.write = 1'b1;
            job.beat  = beat;
            ing_jobs.push_back(job);
          end
        end
      end
    end
    if (ing_jobs.size() > 0) begin
      ing_job_t job;
      job = ing_jobs.pop_front();
      ing_lbuf_alloc_valid_i = job.alloc;
      ing_lbuf_alloc_trk_i = TRK_W'(job.trk);
      if (job.write) begin
        ing_lbuf_wr_valid_i = 1'b1;
        ing_lbuf_wr_i.trk = TRK_W'(job.trk);
        ing_lbuf_wr_i.beat = BEAT_W'(job.beat);
        ing_lbuf_wr_i.data = ing_data[job.trk][job.beat];
        ing_lbuf_wr_i.strb = ing_strb[job.trk][job.beat];
        ing_lbuf_wr_i.poison = ing_poison[job.trk][job.beat];
      end
      // The last ingress cycle of a tracker hands it to the fill
      if (ing_jobs.size() == 0 || ing_jobs[0].trk != job.trk) begin
        for (int beat = 0; beat < NUM_BEATS; beat++) begin
          lgn_fill_beat_t fill;
          fill.trk = TRK_W'(job.trk);
          fill.beat = BEAT_W'(beat);
          fill.data = fill_data[job.trk][beat];
          fill.poison = fill_poison[job.trk][beat];
          fill.err = fill_err[job.trk][beat];
          fill_queue.push_back(fill);
        end
        phase[job.trk] = P_FILL;
      end
    end

    // MEMORY FILL
    if (!fill_valid_q && fill_queue.size() > 0 && rand_below(100) < 70) begin
      fill_q = fill_queue.pop_front();
      fill_valid_q = 1'b1;
    end
    axi_lbuf_fill_valid_i = fill_valid_q;
    axi_lbuf_fill_i = fill_q;

    // VICTIM CAPTURE
    da_lbuf_vic_valid_i = 1'b0;
    da_lbuf_vic_i = '0;
    if (rand_below(100) < 30) begin
      int trk;
      trk = pick_trk(P_READY);
      if (trk >= 0 && reads_done[trk] >= 2) begin
        phase[trk] = P_VIC;
      end
      trk = pick_trk(P_VIC);
      if (trk >= 0) begin
        int unsigned beat;
        beat = vic_sent[trk][0] ? 1 : (vic_sent[trk][1] ? 0 : rand_below(2));
        if (!vic_sent[trk][beat]) begin
          vic_sent[trk][beat] = 1'b1;
          flip_word[trk][beat] = -1;
          da_lbuf_vic_valid_i = 1'b1;
          da_lbuf_vic_i.trk = TRK_W'(trk);
          da_lbuf_vic_i.beat = BEAT_W'(beat);
          da_lbuf_vic_i.data = vic_data[trk][beat];
          da_lbuf_vic_i.poison = {WORDS_PER_BEAT{vic_poison[trk][beat]}};
        end
      end
    end

    // READ PORTS
    if (!da_req_valid_q && rand_below(100) < 40) begin
      int trk;
      lgn_lb_kind_e src;
      trk = pick_readable(src);
      if (trk >= 0) begin
        da_req_q.trk   = trk;
        da_req_q.src   = src;
        da_req_q.beat  = rand_below(2);
        da_req_valid_q = 1'b1;
        outstanding[trk]++;
      end
    end
    da_lbuf_rd_valid_i = da_req_valid_q;
    da_lbuf_rd_i.src   = da_req_q.src;
    da_lbuf_rd_i.trk   = TRK_W'(da_req_q.trk);
    da_lbuf_rd_i.beat  = BEAT_W'(da_req_q.beat);

    if (!axi_req_valid_q && rand_below(100) < 40) begin
      int trk;
      lgn_lb_kind_e src;
      trk = pick_readable(src);
      if (trk >= 0) begin
        axi_req_q.trk   = trk;
        axi_req_q.src   = src;
        axi_req_q.beat  = rand_below(2);
        axi_req_valid_q = 1'b1;
        outstanding[trk]++;
      end
    end
    axi_lbuf_rd_valid_i = axi_req_valid_q;
    axi_lbuf_rd_i.src   = axi_req_q.src;
    axi_lbuf_rd_i.trk   = TRK_W'(axi_req_q.trk);
    axi_lbuf_rd_i.beat  = BEAT_W'(axi_req_q.beat);
    axi_lbuf_rd_ready_i = rand_below(100) < 60;

    if (!rsp_req_valid_q && rand_below(100) < 30) begin
      int trk;
      lgn_lb_kind_e src;
      trk = pick_readable(src);
      if (trk >= 0) begin
        int unsigned pick;
        rsp_req_q = '0;
        rsp_req_q.src = src;
        rsp_req_q.holder = TRK_W'(trk);
        rsp_req_q.trk = TRK_W'(rand_below(NUM_TRK));
        pick = rand_below(3);
        rsp_req_q.beats = pick == 0 ? 2'b01 : (pick == 1 ? 2'b10 : 2'b11);
        rsp_req_q.port = PORT_W'($urandom);
        rsp_req_q.rid = RID_W'($urandom);
        rsp_req_valid_q = 1'b1;
        outstanding[trk] += int'(rsp_req_q.beats[0]) + int'(rsp_req_q.beats[1]);
      end
    end
    trk_lbuf_rsp_valid_i = rsp_req_valid_q;
    trk_lbuf_rsp_i = rsp_req_q;
    rsp_lbuf_ready_i = rand_below(100) < 60;

    // Trackers leave once their reads are back
    for (int trk = 0; trk < int'(USED_TRK); trk++) begin
      if (phase[trk] == P_VREADY && outstanding[trk] == 0 && reads_done[trk] > 6 && rand_below(
              10
          ) == 0) begin
        phase[trk] = P_FREE;
      end
    end

    #1;

    // HANDSHAKES AND RETURNS OF THE COMING EDGE
    if (axi_lbuf_fill_valid_i && lbuf_axi_fill_ready_o) fill_valid_q = 1'b0;
    if (da_lbuf_rd_valid_i && lbuf_da_rd_ready_o) begin
      da_exp.push_back(da_req_q);
      da_req_valid_q = 1'b0;
    end
    if (axi_lbuf_rd_valid_i && lbuf_axi_rd_ready_o) begin
      axi_exp.push_back(axi_req_q);
      axi_req_valid_q = 1'b0;
    end
    if (trk_lbuf_rsp_valid_i && lbuf_trk_rsp_ready_o) begin
      for (int beat = 0; beat < NUM_BEATS; beat++) begin
        if (rsp_req_q.beats[beat]) begin
          rsp_beat_t exp;
          exp.owner = rsp_req_q.trk;
          exp.holder = rsp_req_q.holder;
          exp.src = rsp_req_q.src;
          exp.beat = beat;
          exp.last = beat == 1 || !rsp_req_q.beats[1];
          exp.port = rsp_req_q.port;
          exp.rid = rsp_req_q.rid;
          rsp_exp.push_back(exp);
        end
      end
      rsp_req_valid_q = 1'b0;
    end

    if (lbuf_da_rd_valid_o) begin
      if (da_exp.size() == 0) fail("unexpected data array return");
      else begin
        read_t exp;
        exp = da_exp.pop_front();
        check_beat("da", lbuf_da_rd_o, exp.trk, exp.src, exp.beat);
      end
    end
    if (lbuf_axi_rd_valid_o && axi_lbuf_rd_ready_i) begin
      if (axi_exp.size() == 0) fail("unexpected memory write return");
      else begin
        read_t exp;
        exp = axi_exp.pop_front();
        check_beat("axi", lbuf_axi_rd_o, exp.trk, exp.src, exp.beat);
      end
    end
    if (lbuf_rsp_valid_o && rsp_lbuf_ready_i) begin
      if (rsp_exp.size() == 0) fail("unexpected response beat");
      else begin
        rsp_beat_t exp;
        lgn_lbuf_beat_t got;
        exp = rsp_exp.pop_front();
        got.data = lbuf_rsp_o.rsp.data;
        got.strb = expected(exp.holder, exp.src, exp.beat).strb;
        got.poison = {WORDS_PER_BEAT{lbuf_rsp_o.rsp.poison}};
        check_beat("rsp", got, exp.holder, exp.src, exp.beat);
        if (lbuf_rsp_o.port != exp.port || lbuf_rsp_o.rsp.rid != exp.rid ||
            lbuf_rsp_o.rsp.last != exp.last || lbuf_rsp_o.rsp.rtype != RSP_DATA) begin
          fail("response header");
        end
        if (lbuf_trk_rsp_done_valid_o != exp.last ||
            (exp.last && lbuf_trk_rsp_done_trk_o != TRK_W'(exp.owner))) begin
          fail("response done");
        end
        if (exp.last) rsps_done++;
      end
    end else if (lbuf_trk_rsp_done_valid_o) begin
      fail("response done without a last beat");
    end

    if (lbuf_trk_fill_done_valid_o) begin
      int unsigned trk;
      trk = lbuf_trk_fill_done_o.trk;
      fills_done++;
      if (trk >= USED_TRK || phase[trk] != P_FILL) fail($sformatf("fill done trk %0d", trk));
      else begin
        if (lbuf_trk_fill_done_o.err != (fill_err[trk][0] || fill_err[trk][1])) fail("fill err");
        phase[trk] = P_READY;
      end
    end
    if (lbuf_trk_vic_done_valid_o) begin
      int unsigned trk;
      trk = lbuf_trk_vic_done_trk_o;
      vics_done++;
      if (trk >= USED_TRK || phase[trk] != P_VIC || !vic_sent[trk][0] || !vic_sent[trk][1]) begin
        fail($sformatf("victim done trk %0d", trk));
      end else begin
        phase[trk] = P_VREADY;
      end
    end
    if (lbuf_err_o.valid) seen_event(lbuf_err_o, ERR_LBUF_UE);
    if (lbuf_ce_err_o.valid) seen_event(lbuf_ce_err_o, ERR_LBUF_CE);
  endtask

  function automatic void seen_event(input lgn_err_evt_t evt, input lgn_err_code_e port_code);
    logic [ERR_INFO_W+4:0] key;
    key = {evt.code, evt.info};
    if (err_seen.exists(key)) err_seen[key]++;
    else err_seen[key] = 1;
    if (evt.code != port_code)
      fail($sformatf("error code %0d on the port of code %0d", evt.code, port_code));
    if (evt.code == ERR_LBUF_CE) begin
      ce_events += 1 + evt.extra;
      ce_extra += evt.extra;
    end else if (evt.code == ERR_LBUF_UE) begin
      ue_events += 1 + evt.extra;
      ue_extra += evt.extra;
    end
    if (!allow_flips) fail("error event without an injected flip");
  endfunction

  // The runner names the test with +TEST
  function automatic string test_name();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_line_buffer";
    return name;
  endfunction

  // RANDOM TRAFFIC
  task automatic random_test();
    repeat (30000) step();
    $display("traffic: %0d beats checked, %0d fills, %0d victims, %0d responses", beats_checked,
             fills_done, vics_done, rsps_done);
    if (fills_done < 100 || vics_done < 100 || rsps_done < 100) fail("too little traffic");

    // Flips in captured victim lines. The line buffer does not rewrite a corrected word, so
    // every read of a flipped beat is corrected and logged. Only a tracker with no read
    // in flight is hit, so that every read after the flip is known to see it.
    allow_flips = 1'b1;
    for (int round = 0; round < 100; round++) begin
      int trk;
      trk = pick_trk(P_VREADY);
      if (trk >= 0 && !flipped[trk] && outstanding[trk] == 0) begin
        int unsigned beat;
        int unsigned bit_index;
        logic twice;
        beat = rand_below(2);
        bit_index = rand_below(BEAT_CODE_W + STRB_CODE_W);
        // A poisoned beat turns uncorrectable with one flip, so only clean beats are hit
        twice = round >= 50;
        if (!vic_poison[trk][beat]) begin
          flipped[trk] = 1'b1;
          flip_word[trk][beat] = bit_index < BEAT_CODE_W ? int'(bit_index / DATA_CODE_W) :
              WORDS_PER_BEAT;
          flip_double[trk][beat] = twice;
          lgn_fault_pkg::flip(lgn_fault_pkg::ram_id(0, lgn_fault_pkg::RAM_LBUF, 2 + beat), trk,
                              bit_index);
          if (twice) begin
            // Second flip in the same word, so the word is uncorrectable
            int unsigned first;
            int unsigned width;
            first = bit_index < BEAT_CODE_W ? (bit_index / DATA_CODE_W) * DATA_CODE_W : BEAT_CODE_W;
            width = bit_index < BEAT_CODE_W ? DATA_CODE_W : STRB_CODE_W;
            lgn_fault_pkg::flip(lgn_fault_pkg::ram_id(0, lgn_fault_pkg::RAM_LBUF, 2 + beat), trk,
                                first + (bit_index - first + 1 + rand_below(width - 1)) % width);
          end
        end
      end
      repeat (50) step();
    end
    repeat (200) step();
    $display("flips: %0d correctable and %0d uncorrectable events", ce_events, ue_events);
    if (ce_events == 0) fail("no correctable event after single flips");
    if (ue_events == 0) fail("no uncorrectable event after double flips");
    // Every expected event is sent with its info, or counted in the extra of another
    // event of the same cycle and code.
    begin
      int unsigned ce_missing;
      int unsigned ue_missing;
      ce_missing = 0;
      ue_missing = 0;
      foreach (err_exp[key]) begin
        int unsigned seen;
        seen = err_seen.exists(key) ? err_seen[key] : 0;
        if (seen > err_exp[key]) begin
          fail($sformatf(
               "error code %0d info %0h: %0d events, expected %0d",
               key[ERR_INFO_W+:5],
               key[ERR_INFO_W-1:0],
               seen,
               err_exp[key]
               ));
        end else if (key[ERR_INFO_W+:5] == ERR_LBUF_CE) begin
          ce_missing += err_exp[key] - seen;
        end else begin
          ue_missing += err_exp[key] - seen;
        end
      end
      if (ce_missing != ce_extra || ue_missing != ue_extra) begin
        fail($sformatf(
             "events without info: %0d correctable and %0d uncorrectable, extra %0d and %0d",
             ce_missing,
             ue_missing,
             ce_extra,
             ue_extra
             ));
      end
    end
    foreach (err_seen[key]) begin
      if (!err_exp.exists(key)) begin
        fail($sformatf(
             "unexpected error code %0d info %0h, %0d events",
             key[ERR_INFO_W+:5],
             key[ERR_INFO_W-1:0],
             err_seen[key]
             ));
      end
    end
  endtask

  // DIRECTED TESTS
  int unsigned directed_fill_done;
  int unsigned directed_err_events;

  lgn_err_evt_t directed_events[$];

  always @(posedge clk_i) begin
    if (rst_ni && lbuf_trk_fill_done_valid_o) directed_fill_done++;
    if (rst_ni && (lbuf_err_o.valid || lbuf_ce_err_o.valid)) directed_err_events++;
    if (rst_ni && lbuf_err_o.valid) directed_events.push_back(lbuf_err_o);
    if (rst_ni && lbuf_ce_err_o.valid) directed_events.push_back(lbuf_ce_err_o);
  end

  task automatic quiet_inputs();
    ing_lbuf_alloc_valid_i = 1'b0;
    ing_lbuf_wr_valid_i = 1'b0;
    axi_lbuf_fill_valid_i = 1'b0;
    da_lbuf_vic_valid_i = 1'b0;
    da_lbuf_rd_valid_i = 1'b0;
    axi_lbuf_rd_valid_i = 1'b0;
    trk_lbuf_rsp_valid_i = 1'b0;
    axi_lbuf_rd_ready_i = 1'b1;
    rsp_lbuf_ready_i = 1'b1;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      cycle++;
      quiet_inputs();
    end
  endtask

  // Inputs are driven after the falling edge, and a handshake is taken at the rising edge
  task automatic send_fill(input int unsigned trk, input int unsigned beat);
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
    axi_lbuf_fill_valid_i = 1'b1;
    axi_lbuf_fill_i = '0;
    axi_lbuf_fill_i.trk = TRK_W'(trk);
    axi_lbuf_fill_i.beat = BEAT_W'(beat);
    axi_lbuf_fill_i.data = fill_data[trk][beat];
    axi_lbuf_fill_i.poison = fill_poison[trk][beat];
    axi_lbuf_fill_i.err = fill_err[trk][beat];
    #1;
    while (!lbuf_axi_fill_ready_o) begin
      @(negedge clk_i);
      cycle++;
      #1;
    end
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
  endtask

  task automatic ingress_write(input int unsigned trk, input int unsigned beat, input logic alloc);
    ing_lbuf_alloc_valid_i = alloc;
    ing_lbuf_alloc_trk_i = TRK_W'(trk);
    ing_lbuf_wr_valid_i = 1'b1;
    ing_lbuf_wr_i = '0;
    ing_lbuf_wr_i.trk = TRK_W'(trk);
    ing_lbuf_wr_i.beat = BEAT_W'(beat);
    ing_lbuf_wr_i.data = ing_data[trk][beat];
    ing_lbuf_wr_i.strb = ing_strb[trk][beat];
    ing_lbuf_wr_i.poison = ing_poison[trk][beat];
    ing_flag[trk][beat] = 1'b1;
  endtask

  task automatic read_beat(input int unsigned trk, input int unsigned beat,
                           output lgn_lbuf_beat_t got);
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
    axi_lbuf_rd_valid_i = 1'b1;
    axi_lbuf_rd_i = '0;
    axi_lbuf_rd_i.src = LB_REQ;
    axi_lbuf_rd_i.trk = TRK_W'(trk);
    axi_lbuf_rd_i.beat = BEAT_W'(beat);
    #1;
    while (!lbuf_axi_rd_ready_o) begin
      @(negedge clk_i);
      cycle++;
      #1;
    end
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
    #1;
    while (!lbuf_axi_rd_valid_o) begin
      @(negedge clk_i);
      cycle++;
      #1;
    end
    got = lbuf_axi_rd_o;
  endtask

  // New contents of one tracker's lines in the model, without poison or fill errors
  function automatic void new_line(input int unsigned trk);
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      ing_flag[trk][beat] = 1'b0;
      ing_data[trk][beat] = rand_beat();
      ing_strb[trk][beat] = {$urandom};
      ing_poison[trk][beat] = 1'b0;
      fill_data[trk][beat] = rand_beat();
      fill_poison[trk][beat] = 1'b0;
      fill_err[trk][beat] = 1'b0;
    end
  endfunction

  // A fill completes only once both of its beats are in the request line, also when the
  // tracker is allocated in the first cycle after a reset that cut the fill pipeline.
  task automatic reset_fill_test();
    lgn_lbuf_beat_t got;

    // Fill that leaves beat 1 as the last one through the pipeline
    new_line(RESET_TRK);
    @(negedge clk_i);
    quiet_inputs();
    ing_lbuf_alloc_valid_i = 1'b1;
    ing_lbuf_alloc_trk_i   = TRK_W'(RESET_TRK);
    send_fill(RESET_TRK, 0);
    send_fill(RESET_TRK, 1);
    idle(20);
    if (directed_fill_done != 1)
      fail($sformatf("%0d fill done events, expected 1", directed_fill_done));

    // Reset, then allocate in the first cycle after it
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle(2);
    new_line(RESET_TRK);
    directed_fill_done = 0;
    rst_ni = 1'b1;
    ing_lbuf_alloc_valid_i = 1'b1;
    ing_lbuf_alloc_trk_i = TRK_W'(RESET_TRK);
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
    ingress_write(RESET_TRK, 0, 1'b0);
    idle(2);

    send_fill(RESET_TRK, 0);
    idle(20);
    if (directed_fill_done != 0) fail("fill done before its second beat was written");
    send_fill(RESET_TRK, 1);
    idle(20);
    if (directed_fill_done != 1)
      fail($sformatf("%0d fill done events, expected 1", directed_fill_done));

    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      lgn_lbuf_beat_t exp;
      read_beat(RESET_TRK, beat, got);
      exp = expected(RESET_TRK, LB_REQ, beat);
      if (got.data != exp.data || got.strb != exp.strb || got.poison != exp.poison) begin
        fail($sformatf(
             "beat %0d after the reset: strb %h/%h data %s",
             beat,
             got.strb,
             exp.strb,
             got.data == exp.data ? "ok" : "differs"
             ));
      end
    end
    idle(10);
    if (directed_err_events != 0) fail("error event without an injected flip");
  endtask

  // A write without allocation leaves a beat that ingress did not write and memory did not
  // fill. Reading it gives clear strobes, no poison and no error event.
  task automatic unwritten_beat_test();
    lgn_lbuf_beat_t got;

    // A first use leaves a valid code in both rows
    new_line(UNWRITTEN_TRK);
    @(negedge clk_i);
    quiet_inputs();
    ing_lbuf_alloc_valid_i = 1'b1;
    ing_lbuf_alloc_trk_i   = TRK_W'(UNWRITTEN_TRK);
    send_fill(UNWRITTEN_TRK, 0);
    send_fill(UNWRITTEN_TRK, 1);
    idle(20);

    // Second use writes beat 0 only
    new_line(UNWRITTEN_TRK);
    @(negedge clk_i);
    cycle++;
    quiet_inputs();
    ingress_write(UNWRITTEN_TRK, 0, 1'b1);
    idle(4);

    read_beat(UNWRITTEN_TRK, 1, got);
    if (got.strb != '0 || got.poison != '0) begin
      fail($sformatf("unwritten beat: strb %h poison %0b", got.strb, got.poison));
    end
    read_beat(UNWRITTEN_TRK, 0, got);
    if (got.strb != ing_strb[UNWRITTEN_TRK][0] || got.poison != '0) begin
      fail($sformatf(
           "written beat: strb %h/%h poison %0b", got.strb, ing_strb[UNWRITTEN_TRK][0], got.poison
           ));
    end
    for (int index = 0; index < STRB_W; index++) begin
      if (ing_strb[UNWRITTEN_TRK][0][index] &&
          got.data[index*8+:8] != ing_data[UNWRITTEN_TRK][0][index/8][(index%8)*8+:8]) begin
        fail($sformatf("written beat byte %0d", index));
      end
    end
    idle(10);
    if (directed_err_events != 0) begin
      fail($sformatf("%0d error events without an injected flip", directed_err_events));
    end
  endtask

  // One read of a beat with flips in several words gives one event: the lowest
  // uncorrectable word, else the lowest correctable word, with the strobe word as word 4.
  // A poisoned word gives none, and one more flip in it makes it uncorrectable.
  typedef struct {
    string name;
    logic poison;
    int unsigned flips[$];  // bit indices in the row, two in one word make it uncorrectable
    logic expect_event;
    lgn_err_code_e code;
    int unsigned word;
  } priority_case_t;

  priority_case_t cases[$];

  function automatic void add_case(
      input string name, input logic poison, input int unsigned flip_count,
      input int unsigned flip_0, input int unsigned flip_1, input int unsigned flip_2,
      input int unsigned flip_3, input lgn_err_code_e code, input int unsigned word);
    priority_case_t one;
    int unsigned bits[4];
    bits = '{flip_0, flip_1, flip_2, flip_3};
    one.name = name;
    one.poison = poison;
    for (int index = 0; index < int'(flip_count); index++) one.flips.push_back(bits[index]);
    one.expect_event = code != ERR_NONE;
    one.code = code;
    one.word = word;
    cases.push_back(one);
  endfunction

  task automatic err_priority_test();
    lgn_lbuf_beat_t got;
    add_case("two correctable words", 1'b0, 2, 2 * DATA_CODE_W + 5, DATA_CODE_W + 70, 0, 0,
             ERR_LBUF_CE, 1);
    add_case("uncorrectable above correctable", 1'b0, 3, 3, 3 * DATA_CODE_W + 9,
             3 * DATA_CODE_W + 40, 0, ERR_LBUF_UE, 3);
    add_case("two uncorrectable words", 1'b0, 4, 3 * DATA_CODE_W + 1, 3 * DATA_CODE_W + 2,
             2 * DATA_CODE_W + 7, 2 * DATA_CODE_W + 66, ERR_LBUF_UE, 2);
    add_case("correctable strobe word and data word", 1'b0, 2, BEAT_CODE_W + 3,
             2 * DATA_CODE_W + 11, 0, 0, ERR_LBUF_CE, 2);
    add_case("correctable strobe word alone", 1'b0, 1, BEAT_CODE_W + 20, 0, 0, 0, ERR_LBUF_CE,
             WORDS_PER_BEAT);
    add_case("uncorrectable strobe word", 1'b0, 3, BEAT_CODE_W + 3, BEAT_CODE_W + 35, 17, 0,
             ERR_LBUF_UE, WORDS_PER_BEAT);
    add_case("poisoned words", 1'b1, 0, 0, 0, 0, 0, ERR_NONE, 0);
    add_case("poisoned word with one flip", 1'b1, 1, DATA_CODE_W + 12, 0, 0, 0, ERR_LBUF_UE, 1);

    foreach (cases[index]) begin
      logic [ERR_INFO_W-1:0] info;
      new_line(PRIORITY_TRK);
      ing_strb[PRIORITY_TRK][0]   = '1;
      ing_poison[PRIORITY_TRK][0] = cases[index].poison;
      @(negedge clk_i);
      cycle++;
      quiet_inputs();
      ingress_write(PRIORITY_TRK, 0, 1'b1);
      idle(2);
      foreach (cases[index].flips[flip]) begin
        lgn_fault_pkg::flip(lgn_fault_pkg::ram_id(0, lgn_fault_pkg::RAM_LBUF, 0), PRIORITY_TRK,
                            cases[index].flips[flip]);
      end
      idle(2);
      directed_events.delete();
      read_beat(PRIORITY_TRK, 0, got);
      idle(4);
      info = ERR_INFO_W'(PRIORITY_TRK) | (ERR_INFO_W'(cases[index].word) << 8);
      if (!cases[index].expect_event) begin
        if (directed_events.size() != 0) begin
          fail($sformatf("%s: %0d events, expected none", cases[index].name, directed_events.size()
               ));
        end
      end else if (directed_events.size() != 1) begin
        fail($sformatf("%s: %0d events, expected one", cases[index].name, directed_events.size()));
      end else if (directed_events[0].code != cases[index].code ||
                   directed_events[0].info != info || directed_events[0].extra != '0) begin
        fail($sformatf(
             "%s: code %0d info %0h extra %0d, expected code %0d info %0h",
             cases[index].name,
             directed_events[0].code,
             directed_events[0].info,
             directed_events[0].extra,
             cases[index].code,
             info
             ));
      end
    end
  endtask

  // CYCLE WATCHDOG
  longint unsigned cycle_limit = CYCLE_LIMIT;
  longint unsigned clock_count = 0;

  always @(posedge clk_i) begin
    clock_count++;
    if (clock_count == cycle_limit) begin
      $display("FAIL %s: cycle watchdog, no verdict after %0d cycles", test_name(), clock_count);
      $finish;
    end
  end

  initial begin
    int unsigned seed;
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycle_limit));
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    beats_checked = 0;
    allow_flips = 1'b0;
    fill_valid_q = 1'b0;
    da_req_valid_q = 1'b0;
    axi_req_valid_q = 1'b0;
    rsp_req_valid_q = 1'b0;
    for (int trk = 0; trk < int'(USED_TRK); trk++) begin
      phase[trk] = P_FREE;
      outstanding[trk] = 0;
      flipped[trk] = 1'b0;
      for (int beat = 0; beat < NUM_BEATS; beat++) begin
        flip_word[trk][beat]   = -1;
        flip_double[trk][beat] = 1'b0;
      end
    end
    ing_lbuf_alloc_valid_i = 1'b0;
    ing_lbuf_wr_valid_i = 1'b0;
    axi_lbuf_fill_valid_i = 1'b0;
    da_lbuf_vic_valid_i = 1'b0;
    da_lbuf_rd_valid_i = 1'b0;
    axi_lbuf_rd_valid_i = 1'b0;
    trk_lbuf_rsp_valid_i = 1'b0;
    rsp_lbuf_ready_i = 1'b0;
    axi_lbuf_rd_ready_i = 1'b0;
    ing_lbuf_alloc_trk_i = '0;
    ing_lbuf_wr_i = '0;
    axi_lbuf_fill_i = '0;
    da_lbuf_vic_i = '0;
    da_lbuf_rd_i = '0;
    axi_lbuf_rd_i = '0;
    trk_lbuf_rsp_i = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    if (test_name() == "line_buffer_reset_fill") reset_fill_test();
    else if (test_name() == "line_buffer_unwritten_beat") unwritten_beat_test();
    else if (test_name() == "line_buffer_err_priority") err_priority_test();
    else random_test();

    if (errors == 0) $display("PASS %s", test_name());
    else $display("FAIL %s: %0d errors", test_name(), errors);
    $finish;
  end

endmodule
