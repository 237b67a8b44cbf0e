// ASAP7 SRAM macro table and the tiling choice of the RAM wrappers.
`ifdef SYNTHESIS

package lgn_macro_pkg;

  localparam int unsigned FLOP_MAX_BITS = 4096;  // the flow's limit for inferred memories
  localparam int unsigned MACRO_COST = 1000;  // placement overhead per macro, square microns

  // SINGLE-PORT MACROS (fakeram7)
  localparam int unsigned NUM_SP = 9;
  localparam int unsigned SP_DEPTH[NUM_SP] = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam int unsigned SP_WIDTH[NUM_SP] = '{39, 256, 256, 32, 34, 64, 21, 25, 28};
  localparam int unsigned SP_AREA[NUM_SP] = '{3387, 2793, 1556, 351, 375, 361, 62, 79, 88};

  // ONE-READ-ONE-WRITE MACROS (fakeregfile)
  localparam int unsigned NUM_RF = 3;
  localparam int unsigned RF_DEPTH[NUM_RF] = '{64, 128, 32};
  localparam int unsigned RF_WIDTH[NUM_RF] = '{64, 64, 46};
  localparam int unsigned RF_AREA[NUM_RF] = '{234, 281, 102};

  function automatic int unsigned ceil_div(input int unsigned value, input int unsigned unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic int unsigned sp_pick(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = '1;
    for (int unsigned macro = 0; macro < NUM_SP; macro++) begin
      int unsigned count;
      int unsigned cost;
      count = ceil_div(depth, SP_DEPTH[macro]) * ceil_div(width, SP_WIDTH[macro]);
      cost  = count * (SP_AREA[macro] + MACRO_COST);
      if (cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_pick(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = '1;
    for (int unsigned macro = 0; macro < NUM_RF; macro++) begin
      int unsigned count;
      int unsigned cost;
      count = ceil_div(depth, RF_DEPTH[macro]) * ceil_div(width, RF_WIDTH[macro]);
      cost  = count * (RF_AREA[macro] + MACRO_COST);
      if (cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage

`endif
