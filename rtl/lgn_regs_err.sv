// Error records: event capture, counting and the first-error fields.
module lgn_regs_err
  import lgn_pkg::*;
#(
    localparam int unsigned NUM_RECORDS = 1 + 2 * NUM_SLICES,
    localparam int unsigned REC_COUNT_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // EVENTS
    input lgn_err_evt_t [NUM_SLICES-1:0][NUM_ERR_SRC-1:0] slice_regs_err_i,
    input lgn_err_evt_t                                   regs_err_i,

    // RECORDS (0 request, 1 + 2s correctable and 2 + 2s uncorrectable of slice s)
    input logic [NUM_RECORDS-1:0] rec_clear_i,
    output logic [NUM_RECORDS-1:0] rec_valid_o,
    output logic [NUM_RECORDS-1:0] rec_overflow_o,
    output lgn_err_code_e [NUM_RECORDS-1:0] rec_code_o,
    output logic [NUM_RECORDS-1:0][REC_COUNT_W-1:0] rec_count_o,
    output logic [NUM_RECORDS-1:0][ERR_INFO_W-1:0] rec_info_o,
    output logic [NUM_RECORDS-1:0][SLICE_W-1:0] rec_slice_o,
    output logic [NUM_RECORDS-1:0] rec_event_o  // one cycle per update
);

  localparam int unsigned NUM_EVENTS = NUM_SLICES * NUM_ERR_SRC + 1;
  localparam int unsigned WEIGHT_W = ERR_EXTRA_W + 1;
  localparam int unsigned INC_W = $clog2(NUM_EVENTS * (1 << ERR_EXTRA_W) + 1);
  localparam int unsigned SUM_W = REC_COUNT_W + 1;
  localparam int unsigned REC_REQ = 0;
  localparam logic [REC_COUNT_W-1:0] COUNT_MAX = '1;

  // STAGE 1: REGISTERED EVENTS
  lgn_err_evt_t [NUM_EVENTS-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int src = 0; src < NUM_ERR_SRC; src++) begin
          event_q[slice*NUM_ERR_SRC+src] <= slice_regs_err_i[slice][src];
        end
      end
      event_q[NUM_EVENTS-1] <= regs_err_i;
    end
  end

  // STAGE 2: PER RECORD COUNT AND FIRST EVENT
  // Each event weighs one plus its extra events. The weights of one cycle are summed, and
  // the event with the lowest slice and source index is the candidate for the first-error
  // fields.
  logic [NUM_RECORDS-1:0][NUM_EVENTS-1:0] hit;
  logic [NUM_EVENTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_RECORDS-1:0][INC_W-1:0] inc;
  lgn_err_code_e [NUM_RECORDS-1:0] first_code;
  logic [NUM_RECORDS-1:0][ERR_INFO_W-1:0] first_info;
  logic [NUM_RECORDS-1:0][SLICE_W-1:0] first_slice;
  logic [NUM_RECORDS-1:0][INC_W-1:0] inc_q;
  lgn_err_code_e [NUM_RECORDS-1:0] first_code_q;
  logic [NUM_RECORDS-1:0][ERR_INFO_W-1:0] first_info_q;
  logic [NUM_RECORDS-1:0][SLICE_W-1:0] first_slice_q;

  always_comb begin
    for (int ev = 0; ev < NUM_EVENTS; ev++) begin
      weight[ev] = WEIGHT_W'(event_q[ev].extra) + WEIGHT_W'(1);
    end
  end

  always_comb begin
    hit = '0;
    for (int ev = 0; ev < NUM_EVENTS; ev++) begin
      if (event_q[ev].valid) begin
        if (err_is_request(event_q[ev].code)) begin
          hit[REC_REQ][ev] = 1'b1;
        end else if (ev < NUM_EVENTS - 1) begin
          if (err_is_correctable(event_q[ev].code)) begin
            hit[1+2*(ev/NUM_ERR_SRC)][ev] = 1'b1;
          end else if (err_is_uncorrectable(event_q[ev].code)) begin
            hit[2+2*(ev/NUM_ERR_SRC)][ev] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int rec = 0; rec < NUM_RECORDS; rec++) begin
      inc[rec] = '0;
      first_code[rec] = ERR_NONE;
      first_info[rec] = '0;
      first_slice[rec] = '0;
      for (int ev = 0; ev < NUM_EVENTS; ev++) begin
        inc[rec] = inc[rec] + (hit[rec][ev] ? INC_W'(weight[ev]) : INC_W'(0));
      end
      for (int ev = NUM_EVENTS - 1; ev >= 0; ev--) begin
        if (hit[rec][ev]) begin
          first_code[rec]  = event_q[ev].code;
          first_info[rec]  = event_q[ev].info;
          first_slice[rec] = (ev < NUM_EVENTS - 1) ? SLICE_W'(ev / NUM_ERR_SRC) : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
      first_code_q <= {NUM_RECORDS{ERR_NONE}};
      first_info_q <= '0;
      first_slice_q <= '0;
    end else begin
      inc_q <= inc;
      first_code_q <= first_code;
      first_info_q <= first_info;
      first_slice_q <= first_slice;
    end
  end

  // STAGE 3: RECORDS
  // A clear in the same cycle as new events leaves a record holding only the new events.
  for (genvar rec = 0; rec < NUM_RECORDS; rec++) begin : g_rec
    logic valid_base;
    logic [REC_COUNT_W-1:0] count_base;
    logic overflow_base;
    logic [SUM_W-1:0] sum;
    logic capture;
    logic update;

    assign valid_base = rec_valid_o[rec] && !rec_clear_i[rec];
    assign count_base = rec_clear_i[rec] ? '0 : rec_count_o[rec];
    assign overflow_base = rec_overflow_o[rec] && !rec_clear_i[rec];
    assign sum = SUM_W'(count_base) + SUM_W'(inc_q[rec]);
    assign capture = !valid_base && (inc_q[rec] != '0);
    assign update = rec_clear_i[rec] || (inc_q[rec] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_valid_o[rec] <= 1'b0;
        rec_count_o[rec] <= '0;
        rec_overflow_o[rec] <= 1'b0;
      end else if (update) begin
        rec_valid_o[rec] <= valid_base || (inc_q[rec] != '0);
        rec_count_o[rec] <= sum[REC_COUNT_W] ? COUNT_MAX : sum[REC_COUNT_W-1:0];
        rec_overflow_o[rec] <= overflow_base || (sum > SUM_W'(1));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_code_o[rec]  <= ERR_NONE;
        rec_info_o[rec]  <= '0;
        rec_slice_o[rec] <= '0;
      end else if (capture || rec_clear_i[rec]) begin
        rec_code_o[rec]  <= capture ? first_code_q[rec] : ERR_NONE;
        rec_info_o[rec]  <= capture ? first_info_q[rec] : '0;
        rec_slice_o[rec] <= capture ? first_slice_q[rec] : '0;
      end
    end

    assign rec_event_o[rec] = inc_q[rec] != '0;
  end

endmodule
