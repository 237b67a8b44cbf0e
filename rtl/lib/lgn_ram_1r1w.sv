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
  // The model does no work in a cycle without a read or a write, so an idle RAM costs the
  // simulation nothing. Queued flips and the output noise are handled at the next access.
  localparam int unsigned FILL_W = ((WIDTH + 31) / 32) * 32;

  logic        [WIDTH-1:0] mem        [DEPTH];
  logic        [WIDTH-1:0] rdata_q;
  logic        [WIDTH-1:0] noise_q;
  logic                    read_q;
  int unsigned             fault_id;
  longint                  first_edge;
  longint                  period;
  int unsigned             edges_seen;

  initial begin
    edges_seen = 0;
  end

  // The top level builds every slice from one specialization, so the slice number of
  // the fault-injection id is taken from the instance path.
  initial begin
    string path;
    path = $sformatf("%m");
    fault_id = RAM_ID;
    for (int index = 0; index + 8 < path.len(); index++) begin
      if (path.substr(index, index + 7) == "g_slice[") begin
        fault_id = RAM_ID + lgn_fault_pkg::SLICE_STRIDE * (int'(path[index+8]) - 48);
      end
    end
  end

  function automatic logic [WIDTH-1:0] draw();
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FILL_W-1:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned chunk = 0; chunk < FILL_W / 32; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  initial begin
    for (int unsigned row = 0; row < DEPTH; row++) begin
      mem[row] = draw();
    end
  end

  // A flip queued before the previous edge would have landed there, ahead of this access.
  // A later one lands after the write of this edge. The clock period is taken from the
  // first two edges.
  function automatic void apply_flips(input longint queued_before);
    int unsigned flip_row;
    int unsigned flip_bit;
    while (lgn_fault_pkg::take(
        fault_id, queued_before, flip_row, flip_bit
    )) begin
      if (flip_row < DEPTH && flip_bit < WIDTH) begin
        mem[flip_row][flip_bit] ^= 1'b1;
      end
    end
  endfunction

  // The storage is updated with blocking assignments so that flips land in order with the
  // write of the same edge. Without HOLD_RDATA the output turns random after a cycle
  // without a read, as the macros do, so a user that relies on a held value fails. The
  // noise for the cycles after a read is drawn with the read.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (edges_seen < 2) begin
      if (edges_seen == 0) first_edge = $time;
      else period = $time - first_edge;
      edges_seen++;
    end

    if (!HOLD_RDATA) begin
      read_q <= re_i;
    end

    if (re_i || we_i) begin
      if (lgn_fault_pkg::pending_count() != 0 && edges_seen == 2) begin
        apply_flips($time - period);
      end
      if (re_i) begin
        rdata_q <= mem[raddr_i];
        if (!HOLD_RDATA) begin
          noise_q <= draw();
        end
      end
      if (we_i) begin
        mem[waddr_i] = wdata_i;
      end
      if (lgn_fault_pkg::pending_count() != 0) begin
        apply_flips(lgn_fault_pkg::QUEUED_ANY);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assign rdata_o = (HOLD_RDATA || read_q) ? rdata_q : noise_q;

`endif

endmodule
