// Single-port RAM wrapper.
module lgn_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned RAM_ID = 0,
    parameter bit HOLD_RDATA = 1'b1,  // keep rdata stable between reads
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS

  // MACRO TILING
  localparam bit USE_FLOPS = DEPTH * WIDTH <= lgn_macro_pkg::FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int unsigned MACRO = lgn_macro_pkg::sp_pick(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = lgn_macro_pkg::SP_DEPTH[MACRO];
    localparam int unsigned MACRO_WIDTH = lgn_macro_pkg::SP_WIDTH[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = lgn_macro_pkg::ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = lgn_macro_pkg::ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned GROUP_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] tile_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       tile_wdata;
    logic [    MACRO_ADDR_W-1:0]                       macro_addr;
    logic [         GROUP_W-1:0]                       group;
    logic [         GROUP_W-1:0]                       group_q;
    logic                                              read_q;
    logic [           WIDTH-1:0]                       selected;

    assign tile_wdata = (COLS * MACRO_WIDTH)'(wdata_i);
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign group = (ROWS > 1) ? GROUP_W'(32'(addr_i) >> MACRO_ADDR_W) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        lgn_ram_sp_cell #(
            .MACRO(MACRO)
        ) u_cell (
            .clk_i  (clk_i),
            .ce_i   (req_i && group == GROUP_W'(row)),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_o(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The wrapper has no reset, and read_q is known one cycle after req_i is.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        group_q <= group;
      end
    end

    assign selected = tile_rdata[group_q][WIDTH-1:0];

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
  // The two-port model driven from the one address
  lgn_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .RAM_ID    (RAM_ID),
      .HOLD_RDATA(HOLD_RDATA)
  ) u_model (
      .clk_i  (clk_i),
      .re_i   (req_i && !we_i),
      .raddr_i(addr_i),
      .rdata_o(rdata_o),
      .we_i   (req_i && we_i),
      .waddr_i(addr_i),
      .wdata_i(wdata_i)
  );

`endif

endmodule
