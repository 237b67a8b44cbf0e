// Retries, credit grants and reservation time-outs of a slice.
module lgn_slice_cov
  import lgn_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic           [NUM_PORTS-1:0]                  rej_valid,
    input logic           [NUM_PORTS-1:0]                  rej_pop,
    input lgn_rej_t       [NUM_PORTS-1:0]                  rej,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0] ing_dist_grant,
    input logic                                            credit_timeout,
    input logic           [  NUM_TRK-1:0]                  trk_free,
    input logic           [  NUM_TRK-1:0][LINE_ADDR_W-1:0] trk_line
);

  localparam int unsigned MIN_SET_W = 9;
  // Trackers that one class can hold, with the other class's and maintenance's reserves left
  localparam int unsigned CLASS_MAX = NUM_TRK - CLASS_RESERVE - MAINT_RESERVE;

  logic                   retry;
  logic                   one_set;
  logic [$clog2(NUM_TRK):0] busy;
  logic [  MIN_SET_W-1:0] set;
  logic                   set_seen;

  always_comb begin
    retry = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (rej_valid[port] && rej_pop[port] && rej[port].rtype == RSP_RETRY) retry = 1'b1;
    end
  end

  // Every busy tracker on one set, compared on the set bits that every build has
  always_comb begin
    busy     = '0;
    set      = '0;
    set_seen = 1'b0;
    one_set  = 1'b1;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (!trk_free[trk]) begin
        busy = busy + 1'b1;
        if (set_seen && trk_line[trk][MIN_SET_W-1:0] != set) one_set = 1'b0;
        set      = trk_line[trk][MIN_SET_W-1:0];
        set_seen = 1'b1;
      end
    end
    one_set = one_set && 32'(busy) >= CLASS_MAX;
  end

  covergroup cg_retry_credit @(posedge clk_i);
    option.per_instance = 0;
    cp_retry_one_set: coverpoint retry iff (rst_ni && one_set) {
      bins retry = {1'b1};
    }
    cp_grant: coverpoint (ing_dist_grant != '0) iff (rst_ni) {
      bins grant = {1'b1};
    }
    cp_timeout: coverpoint credit_timeout iff (rst_ni) {
      bins timeout = {1'b1};
    }
  endgroup

  cg_retry_credit cg_retry_credit_i = new();

endmodule

bind lgn_slice lgn_slice_cov u_lgn_slice_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rej_valid     (slice_dist_rej_valid_o),
    .rej_pop       (dist_slice_rej_pop_i),
    .rej           (slice_dist_rej_o),
    .ing_dist_grant(u_ingress.ing_dist_grant_o),
    .credit_timeout(u_ingress.u_credit.timeout_valid_o),
    .trk_free      (u_tracker.free),
    .trk_line      (u_tracker.line)
);
