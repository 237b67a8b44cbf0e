// One-read-one-write RAM wrapper.
module lgn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit HOLD_RDATA = 1'b1,  // keep rdata stable between reads
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

`ifdef SYNTHESIS

  // MACRO TILING
  localparam bit USE_FLOPS = DEPTH * WIDTH <= lgn_macro_pkg::FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int unsigned MACRO = lgn_macro_pkg::rf_pick(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = lgn_macro_pkg::RF_DEPTH[MACRO];
    localparam int unsigned MACRO_WIDTH = lgn_macro_pkg::RF_WIDTH[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = lgn_macro_pkg::ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = lgn_macro_pkg::ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned GROUP_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] tile_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       tile_wdata;
    logic [    MACRO_ADDR_W-1:0]                       macro_raddr;
    logic [    MACRO_ADDR_W-1:0]                       macro_waddr;
    logic [         GROUP_W-1:0]                       rgroup;
    logic [         GROUP_W-1:0]                       wgroup;
    logic [         GROUP_W-1:0]                       rgroup_q;
    logic                                              read_q;
    logic [           WIDTH-1:0]                       selected;

    assign tile_wdata = (COLS * MACRO_WIDTH)'(wdata_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign rgroup = (ROWS > 1) ? GROUP_W'(32'(raddr_i) >> MACRO_ADDR_W) : '0;
    assign wgroup = (ROWS > 1) ? GROUP_W'(32'(waddr_i) >> MACRO_ADDR_W) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        lgn_ram_1r1w_cell #(
            .MACRO(MACRO)
        ) u_cell (
            .clk_i  (clk_i),
            .re_i   (re_i && rgroup == GROUP_W'(row)),
            .raddr_i(macro_raddr),
            .rdata_o(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .we_i   (we_i && wgroup == GROUP_W'(row)),
            .waddr_i(macro_waddr),
            .wdata_i(tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The wrapper has no reset, and read_q is known one cycle after re_i is.
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rgroup_q <= rgroup;
      end
    end

    assign selected = tile_rdata[rgroup_q][WIDTH-1:0];

    // The macros drive unknown data after a cycle without a read, so the last read is held.
    if (HOLD_RDATA) begin : g_hold
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          hold_q <= selected;
        end
      end

      assign rdata_o = read_q ? selected : hold_q;
    end else begin : g_no_hold
      assign rdata_o = selected;
    end
  end

`else

  // BEHAVIOURAL MODEL
  localparam int unsigned FILL_W = ((WIDTH + 31) / 32) * 32;

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // The top level builds every slice from one specialization, so the slice number of
  // the fault-injection id is taken from the instance path.
  int unsigned slice_offset;

  initial begin
    string path;
    path = $sformatf("%m");
    slice_offset = 0;
    for (int index = 0; index + 8 < path.len(); index++) begin
      if (path.substr(index, index + 7) == "g_slice[") begin
        slice_offset = 256 * (int'(path[index+8]) - 48);
      end
    end
  end

  initial begin
    // Bits past WIDTH pad the 32-bit chunks and are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FILL_W-1:0] fill;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned row = 0; row < DEPTH; row++) begin
      for (int unsigned chunk = 0; chunk < FILL_W / 32; chunk++) begin
        fill[chunk*32+:32] = $urandom;
      end
      mem[row] = fill[WIDTH-1:0];
    end
  end

  // The storage is updated with blocking assignments so that queued flips land after the
  // write of the same edge. Without HOLD_RDATA the output turns random after a cycle
  // without a read, as the macros do, so a user that relies on a held value fails.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end else if (!HOLD_RDATA) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [FILL_W-1:0] noise;
      /* verilator lint_on UNUSEDSIGNAL */
      for (int unsigned chunk = 0; chunk < FILL_W / 32; chunk++) begin
        noise[chunk*32+:32] = $urandom;
      end
      rdata_q <= noise[WIDTH-1:0];
    end
    if (we_i) begin
      mem[waddr_i] = wdata_i;
    end

    // Queued flips
    if (lgn_fault_pkg::pending_count() != 0) begin
      int unsigned flip_row;
      int unsigned flip_bit;
      while (lgn_fault_pkg::take(
          slice_offset + RAM_ID, flip_row, flip_bit
      )) begin
        if (flip_row < DEPTH && flip_bit < WIDTH) begin
          mem[flip_row][flip_bit] ^= 1'b1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assign rdata_o = rdata_q;

`endif

endmodule
