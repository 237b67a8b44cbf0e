// Victim choice with free keys, masks, quota flags and busy ways.
module lgn_repl_victim_fv
  import lgn_pkg::*;
#(
    parameter int unsigned SET_W = 11
) (
    input logic clk_i,

    input logic                             t3_valid_i,
    input logic [    SET_W-1:0]             set_t3_i,
    input logic [   PART_W-1:0]             part_t3_i,
    input logic                             safe_t3_i,
    input logic [ NUM_WAYS-1:0]             valid_t3_i,
    input logic [ NUM_WAYS-1:0][  HG_W-1:0] hg_t3_i,
    input logic [ NUM_WAYS-1:0][PART_W-1:0] owner_t3_i,
    input logic [NUM_PARTS-1:0][PART_W-1:0] recency_t3_i,
    input logic [ NUM_WAYS-1:0]             ue_t3_i,
    input logic [ NUM_WAYS-1:0]             way_mask_t3_i,
    input logic                             at_quota_t3_i,
    input logic [NUM_PARTS-1:0]             over_quota_t3_i,
    input logic [NUM_PARTS-1:0][  HG_W-1:0] phg_t3_i,
    input logic [ NUM_WAYS-1:0]             busy_t3_i
);

  // RESET
  // One cycle of reset at the start, then none.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] avail;
  logic [NUM_WAYS-1:0] victim;
  logic [   WAY_W-1:0] victim_way;

  lgn_repl_victim #(
      .SET_W(SET_W)
  ) u_victim (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .t3_valid_i     (t3_valid_i),
      .set_t3_i       (set_t3_i),
      .part_t3_i      (part_t3_i),
      .safe_t3_i      (safe_t3_i),
      .valid_t3_i     (valid_t3_i),
      .hg_t3_i        (hg_t3_i),
      .owner_t3_i     (owner_t3_i),
      .recency_t3_i   (recency_t3_i),
      .ue_t3_i        (ue_t3_i),
      .way_mask_t3_i  (way_mask_t3_i),
      .at_quota_t3_i  (at_quota_t3_i),
      .over_quota_t3_i(over_quota_t3_i),
      .phg_t3_i       (phg_t3_i),
      .busy_t3_i      (busy_t3_i),
      .eligible_t4_o  (eligible),
      .avail_t4_o     (avail),
      .victim_t4_o    (victim),
      .victim_way_t4_o(victim_way)
  );

  // T3 FACTS OF THE REGISTERED CHOICE
  // These load with the unit's T4 registers and reset to values that the cleared
  // registers satisfy, so the induction needs no lemma to tie them together.
  logic [NUM_WAYS-1:0]             busy_q;
  logic [NUM_WAYS-1:0]             valid_q;
  logic [NUM_WAYS-1:0][PART_W-1:0] owner_q;
  logic [  PART_W-1:0]             part_q;
  logic                            at_quota_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      valid_q    <= '0;
      owner_q    <= '0;
      part_q     <= '0;
      at_quota_q <= 1'b0;
    end else if (t3_valid_i) begin
      busy_q     <= busy_t3_i;
      valid_q    <= valid_t3_i;
      owner_q    <= owner_t3_i;
      part_q     <= part_t3_i;
      at_quota_q <= at_quota_t3_i;
    end
  end

`ifdef LGN_FV_LEAST
  // LEAST KEY BY A LINEAR SCAN
  // The unit's keys are taken as given. The scan keeps the first way of the least key.
  logic [NUM_WAYS-1:0] least;
  logic [NUM_WAYS-1:0] least_q;

  always_comb begin
    logic             found;
    logic [WAY_W-1:0] best;

    found = 1'b0;
    best  = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (u_victim.avail[way] && (!found || u_victim.key[way] < u_victim.key[best])) begin
        found = 1'b1;
        best  = WAY_W'(way);
      end
    end
    least = found ? (NUM_WAYS'(1) << best) : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      least_q <= '0;
    end else if (t3_valid_i) begin
      least_q <= least;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (victim == least_q);
    end
  end
`endif

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // At most one victim, a way that was idle at T3 and that the partition may use
      assert ((victim & (victim - 1'b1)) == '0);
      assert ((victim & busy_q) == '0);
      assert ((victim & ~eligible) == '0);
      assert ((victim & ~avail) == '0);
      assert (victim == '0 || victim == (NUM_WAYS'(1) << victim_way));

      // Available ways are eligible ways that were idle
      assert ((avail & ~eligible) == '0);
      assert ((avail & busy_q) == '0);

      // A partition at its quota may only replace its own valid lines
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        assert (!eligible[way] || !at_quota_q || (valid_q[way] && owner_q[way] == part_q));
      end
    end
  end

endmodule
