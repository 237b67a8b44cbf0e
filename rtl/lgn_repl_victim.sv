// Victim choice at T3: per-way keys, their pairwise order and the idle winner.
module lgn_repl_victim
  import lgn_pkg::*;
#(
    parameter int unsigned WAYS  = NUM_WAYS,
    parameter int unsigned SET_W = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // KEYS AT T3
    input logic                             t3_valid_i,
    input logic [    SET_W-1:0]             set_t3_i,
    input logic [   PART_W-1:0]             part_t3_i,
    input logic                             safe_t3_i,        // parity recovery order
    input logic [     WAYS-1:0]             valid_t3_i,
    input logic [     WAYS-1:0][  HG_W-1:0] hg_t3_i,
    input logic [     WAYS-1:0][PART_W-1:0] owner_t3_i,
    input logic [NUM_PARTS-1:0][PART_W-1:0] recency_t3_i,
    input logic [     WAYS-1:0]             ue_t3_i,
    input logic [     WAYS-1:0]             way_mask_t3_i,
    input logic                             at_quota_t3_i,
    input logic [NUM_PARTS-1:0]             over_quota_t3_i,
    input logic [NUM_PARTS-1:0][  HG_W-1:0] phg_t3_i,
    input logic [     WAYS-1:0]             busy_t3_i,

    // CHOICE, REGISTERED FOR T4
    output logic [ WAYS-1:0] eligible_t4_o,
    output logic [ WAYS-1:0] avail_t4_o,
    output logic [ WAYS-1:0] victim_t4_o,
    output logic [WAY_W-1:0] victim_way_t4_o
);

  localparam int unsigned CLASS_W = 2;
  localparam int unsigned LIFE_W = HG_W + 1;
  localparam int unsigned KEY_W = CLASS_W + LIFE_W + PART_W;

  typedef enum logic [CLASS_W-1:0] {
    CLASS_INVALID = 2'd0,
    CLASS_OVER    = 2'd1,
    CLASS_LIFE    = 2'd2,
    CLASS_SAFE    = 2'd3
  } key_class_e;

  typedef struct packed {
    key_class_e        cls;
    logic [LIFE_W-1:0] life;     // remaining life plus 15
    logic [PART_W-1:0] recency;  // 15 minus the owner's position, least recent first
  } key_t;

  // MONITOR SET
  logic              monitor;
  logic [PART_W-1:0] monitor_owner;

  assign monitor       = is_monitor_set(32'(set_t3_i), SET_W);
  assign monitor_owner = monitor_part(9'(set_t3_i));

  // RECENCY POSITION OF EVERY PARTITION
  logic [NUM_PARTS-1:0][PART_W-1:0] position;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      position[part] = PART_W'(NUM_PARTS - 1);
      for (int unsigned slot = NUM_PARTS; slot > 0; slot--) begin
        if (recency_t3_i[slot-1] == PART_W'(part)) begin
          position[part] = PART_W'(slot - 1);
        end
      end
    end
  end

  // PER-WAY KEYS
  key_t [WAYS-1:0] key;
  logic [WAYS-1:0] eligible;
  logic [WAYS-1:0] candidate;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [  HG_W-1:0] effective;
      logic [PART_W-1:0] owner;

      owner = owner_t3_i[way];
      effective = (monitor && owner == monitor_owner) ? HG_W'(HG_MAX) : phg_t3_i[owner];

      key[way] = '0;
      if (!valid_t3_i[way]) begin
        key[way].cls = CLASS_INVALID;
      end else if (safe_t3_i) begin
        key[way].cls = CLASS_SAFE;
      end else begin
        key[way].cls = over_quota_t3_i[owner] ? CLASS_OVER : CLASS_LIFE;
        key[way].life = LIFE_W'({1'b0, effective}) - LIFE_W'({1'b0, hg_t3_i[way]})
                      + LIFE_W'(HG_MAX);
        key[way].recency = PART_W'(NUM_PARTS - 1) - position[owner];
      end

      eligible[way] = way_mask_t3_i[way]
                    && (!at_quota_t3_i || (valid_t3_i[way] && owner == part_t3_i));
      candidate[way] = eligible[way] && !ue_t3_i[way];
    end
  end

  // PAIRWISE ORDER
  // A way precedes another with a smaller key, and the lower way wins a tie.
  logic [WAYS-1:0][WAYS-1:0] precedes;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = 0; other < WAYS; other++) begin
        if (other == way) begin
          precedes[way][other] = 1'b1;
        end else if (way < other) begin
          precedes[way][other] = KEY_W'(key[way]) <= KEY_W'(key[other]);
        end else begin
          precedes[way][other] = KEY_W'(key[way]) < KEY_W'(key[other]);
        end
      end
    end
  end

  // CHOICE AMONG IDLE CANDIDATES
  logic [ WAYS-1:0]           avail;
  logic [ WAYS-1:0][WAYS-1:0] wins;
  logic [ WAYS-1:0]           victim;
  logic [WAY_W-1:0]           victim_way;

  assign avail = candidate & ~busy_t3_i;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = 0; other < WAYS; other++) begin
        wins[way][other] = !avail[other] || precedes[way][other];
      end
    end
  end

  always_comb begin
    victim_way = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      victim[way] = avail[way] && (&wins[way]);
      if (victim[way]) begin
        victim_way = victim_way | WAY_W'(way);
      end
    end
  end

  // T4 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_t4_o   <= '0;
      avail_t4_o      <= '0;
      victim_t4_o     <= '0;
      victim_way_t4_o <= '0;
    end else if (t3_valid_i) begin
      eligible_t4_o   <= eligible;
      avail_t4_o      <= avail;
      victim_t4_o     <= victim;
      victim_way_t4_o <= victim_way;
    end
  end

endmodule
