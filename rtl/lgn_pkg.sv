// Shared parameters, encodings and inter-unit structures of the last-level cache.
package lgn_pkg;

  // GEOMETRY
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned NUM_PARTS = 16;
  localparam int unsigned NUM_BEATS = 2;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned PARITIES = NUM_BANKS / NUM_BEATS;  // set parities, one bank each per beat
  localparam int unsigned DEFAULT_SETS = 2048;
  localparam int unsigned MONITOR_SETS = 32;  // per partition and slice

  localparam int unsigned ADDR_W = 52;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / WORD_W;
  localparam int unsigned LEN_W = 6;
  localparam int unsigned OPC_W = 4;
  localparam int unsigned PART_ID_W = 8;  // on the request channel
  localparam int unsigned PART_W = 4;
  localparam int unsigned RID_W = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned BEAT_W = 1;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned HG_W = 4;
  localparam int unsigned HG_MAX = 15;

  // TRACKERS
  localparam int unsigned NUM_TRK = 64;
  localparam int unsigned TRK_W = 6;
  localparam int unsigned MAX_MEM_READS = NUM_TRK * 3 / 4;  // TRACKERS * 3 / 4 in a smaller slice
  localparam int unsigned CLASS_RESERVE = 4;
  localparam int unsigned MAINT_RESERVE = 2;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned OWED_W = 9;  // owed credits per port and class, saturates at 256
  localparam int unsigned OWED_MAX = 256;
  localparam int unsigned RSV_TIMEOUT = 4096;
  localparam int unsigned DIST_PORT_DEPTH = 3;  // transfers queued per port in the distributor

  // ECC
  localparam int unsigned DATA_CHECK_W = 8;
  localparam int unsigned DATA_CODE_W = WORD_W + DATA_CHECK_W;  // 72
  localparam int unsigned BEAT_CODE_W = WORDS_PER_BEAT * DATA_CODE_W;  // 288
  localparam int unsigned STRB_CHECK_W = 7;
  localparam int unsigned STRB_CODE_W = STRB_W + STRB_CHECK_W;  // 39

  // AXI
  localparam int unsigned AXI_ID_W = TRK_W;
  localparam int unsigned AXI_LEN_W = 8;
  localparam logic [AXI_LEN_W-1:0] AXI_LEN_LINE = 8'd1;  // two beats
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;  // 32 bytes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // QUOTA AND INTERVAL
  localparam int unsigned QUOTA_W = 16;  // active quota per slice, lines
  localparam int unsigned OCC_W = 16;
  localparam int unsigned INTERVAL_LOG2_W = 5;
  localparam int unsigned INTERVAL_LOG2_MIN = 4;
  localparam int unsigned INTERVAL_LOG2_MAX = 24;
  localparam int unsigned INTERVAL_LOG2_RESET = 12;
  localparam int unsigned CNT_W = 32;

  // REQUEST CHANNEL
  typedef enum logic [OPC_W-1:0] {
    OPC_READ  = 4'h0,
    OPC_WRITE = 4'h1,
    OPC_STASH = 4'h2
  } lgn_opcode_e;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0] len;  // bytes minus one
    logic [OPC_W-1:0] opcode;  // raw code, may be illegal
    logic [PART_ID_W-1:0] part;
    logic [RID_W-1:0] rid;
    logic credited;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic poison;
    logic last;
  } lgn_req_t;

  // RESPONSE CHANNEL
  typedef enum logic [1:0] {
    RSP_DATA  = 2'd0,
    RSP_ACK   = 2'd1,
    RSP_ERROR = 2'd2,
    RSP_RETRY = 2'd3
  } lgn_rsp_type_e;

  typedef struct packed {
    lgn_rsp_type_e rtype;
    logic [RID_W-1:0] rid;
    logic [DATA_W-1:0] data;
    logic poison;
    logic last;
    logic [SLICE_W-1:0] slice;  // RETRY only
    logic cls;  // RETRY only
  } lgn_rsp_t;

  localparam int unsigned GRANT_W = NUM_SLICES * NUM_CLASSES;  // bit slice*2+class

  typedef enum logic {
    CLS_READ  = 1'b0,
    CLS_WRITE = 1'b1
  } lgn_class_e;

  // AXI4 CHANNELS
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } lgn_axi_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
    logic user;  // poison
  } lgn_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    logic user;  // poison
  } lgn_axi_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } lgn_axi_b_t;

  // CONFIGURATION FROM REGISTERS
  typedef struct packed {
    logic aging_miss;  // 0 ages per access, 1 per miss
    logic [INTERVAL_LOG2_W-1:0] interval_log2;
    logic [NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
    logic [NUM_PARTS-1:0][QUOTA_W-1:0] quota;
    logic [NUM_PARTS-1:0] stash_en;
  } lgn_part_cfg_t;

  typedef enum logic [1:0] {
    MT_OP_NONE  = 2'd0,
    MT_OP_CLEAN = 2'd1,
    MT_OP_INVAL = 2'd2
  } lgn_mt_op_e;

  typedef enum logic [1:0] {
    MT_SCOPE_ADDR = 2'd0,
    MT_SCOPE_PART = 2'd1,
    MT_SCOPE_ALL  = 2'd2
  } lgn_mt_scope_e;

  typedef struct packed {
    lgn_mt_op_e op;
    lgn_mt_scope_e scope;
    logic [PART_W-1:0] part;
    logic [LINE_ADDR_W-1:0] line;
  } lgn_mt_cmd_t;

  typedef enum logic [1:0] {
    CNT_HIT  = 2'd0,
    CNT_MISS = 2'd1,
    CNT_OCC  = 2'd2
  } lgn_cnt_kind_e;

  typedef struct packed {
    lgn_cnt_kind_e kind;
    logic [PART_W-1:0] part;
  } lgn_cnt_req_t;

  // ERROR EVENTS
  // Bits [4:3] of a code select the record: 0 and 3 request, 1 correctable, 2 uncorrectable.
  typedef enum logic [4:0] {
    ERR_NONE             = 5'd0,
    ERR_REQ_OPCODE       = 5'd1,
    ERR_REQ_CROSS        = 5'd2,
    ERR_REQ_PART         = 5'd3,
    ERR_REQ_CREDIT       = 5'd4,
    ERR_REQ_RSV_TIMEOUT  = 5'd5,
    ERR_REQ_OWED_SAT     = 5'd6,
    ERR_REG_REFUSED      = 5'd7,
    ERR_TAG_CE           = 5'd8,
    ERR_DATA_CE          = 5'd9,
    ERR_REPL_PARITY      = 5'd10,
    ERR_LBUF_CE          = 5'd11,
    ERR_TAG_UE           = 5'd16,
    ERR_DATA_UE          = 5'd17,
    ERR_LBUF_UE          = 5'd18,
    ERR_AXI_RRESP        = 5'd19,
    ERR_AXI_BRESP        = 5'd20,
    ERR_AXI_STRAY_R      = 5'd21,
    ERR_AXI_STRAY_B      = 5'd22,
    ERR_DRAIN_OVER_QUOTA = 5'd23,
    ERR_REQ_FRAME        = 5'd24
  } lgn_err_code_e;

  localparam int unsigned ERR_INFO_W = ADDR_W;
  localparam int unsigned ERR_EXTRA_W = 2;

  // A source that finds several events for one record in a cycle sends the first with the
  // number of the others in extra. The record counts them all and captures only the first.
  typedef struct packed {
    logic valid;
    lgn_err_code_e code;
    logic [ERR_INFO_W-1:0] info;  // byte address, or {set, way} for array errors
    logic [ERR_EXTRA_W-1:0] extra;  // further events of the same record in this cycle
  } lgn_err_evt_t;

  // Error sources inside a slice, one event port each. A lower index is captured first.
  localparam int unsigned ERR_SRC_ING = 0;
  localparam int unsigned ERR_SRC_TP = 1;
  localparam int unsigned ERR_SRC_TRK = 2;
  localparam int unsigned ERR_SRC_DA = 3;  // data array uncorrectable events
  localparam int unsigned ERR_SRC_DA_CE = 4;  // data array correctable events
  localparam int unsigned ERR_SRC_LBUF = 5;  // line buffer uncorrectable events
  localparam int unsigned ERR_SRC_AXI = 6;
  localparam int unsigned ERR_SRC_MT = 7;
  localparam int unsigned ERR_SRC_LBUF_CE = 8;  // line buffer correctable events
  localparam int unsigned NUM_ERR_SRC = 9;

  // SLICE REQUEST AND RESPONSE
  // Header fields that the distributor decodes before its slice register
  typedef struct packed {
    lgn_class_e cls;
    logic opcode_ok;
    logic crosses;
    logic part_ok;
    logic two_beats;  // a write or stash whose range touches both line beats
    logic [OFFSET_W:0] end_byte;  // offset plus len
  } lgn_req_decode_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    lgn_req_decode_t decode;  // header only
    lgn_req_t req;
  } lgn_slice_req_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    lgn_rsp_t rsp;
  } lgn_slice_rsp_t;

  // A RETRY, or an ERROR of an illegal or badly framed request, answered by the ingress
  typedef struct packed {
    lgn_rsp_type_e rtype;
    logic [RID_W-1:0] rid;
    logic cls;
  } lgn_rej_t;

  // TRACKER ATTRIBUTES
  typedef enum logic [1:0] {
    KIND_READ  = 2'd0,
    KIND_WRITE = 2'd1,
    KIND_STASH = 2'd2,
    KIND_MAINT = 2'd3
  } lgn_kind_e;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [RID_W-1:0] rid;
    lgn_kind_e kind;
    logic cls;
    logic [PART_W-1:0] part;
    logic [LINE_ADDR_W-1:0] line;
    logic [OFFSET_W-1:0] offset;
    logic [LEN_W-1:0] len;
    logic [NUM_BEATS-1:0] beats;  // line beats touched
    logic full;  // every byte of the line is written
  } lgn_trk_attr_t;

  // Write data into a tracker's request line
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic poison;  // every word with a strobed byte
  } lgn_lbuf_wr_t;

  // TAG PIPELINE
  typedef enum logic [2:0] {
    TP_OP_REQ       = 3'd0,  // lookup for a request, first issue or reissue
    TP_OP_FILL_FAIL = 3'd1,  // rewrite a failed fill's way invalid
    TP_OP_SWEEP     = 3'd2,  // reset sweep of one set
    TP_OP_MT_CLEAN  = 3'd3,
    TP_OP_MT_INVAL  = 3'd4,
    TP_OP_MT_SCRUB  = 3'd5,
    TP_OP_INSTALL   = 3'd6   // rewrite a filled way whole from its tracker
  } lgn_tp_op_e;

  typedef enum logic [3:0] {
    TP_OUT_READ_HIT  = 4'd0,
    TP_OUT_WRITE_HIT = 4'd1,
    TP_OUT_MISS      = 4'd2,   // victim way allocated
    TP_OUT_PARKED    = 4'd3,   // joined the chain behind link
    TP_OUT_SET_WAIT  = 4'd4,
    TP_OUT_NO_ALLOC  = 4'd5,
    TP_OUT_VIC_HIT   = 4'd6,   // read served from link's victim line
    TP_OUT_VIC_WAIT  = 4'd7,   // write waits for link's write-back response
    TP_OUT_REPLAY    = 4'd8,   // inputs went stale, reissue in order
    TP_OUT_FILL_FAIL = 4'd9,   // failed fill's way is now invalid
    TP_OUT_MT_DONE   = 4'd10,  // maintenance op finished, no write-back
    TP_OUT_MT_WB     = 4'd11,  // maintenance op needs a write-back by trk
    TP_OUT_MT_BUSY   = 4'd12,  // maintenance op met a busy way
    TP_OUT_INSTALL   = 4'd13   // filled way rewritten, its allocation has ended
  } lgn_tp_out_e;

  typedef struct packed {
    lgn_tp_out_e kind;
    logic [TRK_W-1:0] trk;
    logic [LINE_ADDR_W-1:0] line;  // requested line
    logic [WAY_W-1:0] way;
    logic need_fill;  // memory read needed
    logic victim_wb;  // dirty victim to write back
    logic [LINE_ADDR_W-1:0] victim_line;
    logic [TRK_W-1:0] link;  // chain predecessor or victim holder
    logic joins;  // joins the chain behind link
  } lgn_tp_out_t;

  // Address CAM lookup result, valid at T2 for the line sent at T0
  typedef struct packed {
    logic line_hit;  // a chain exists for the line
    logic [TRK_W-1:0] line_tail;
    logic victim_hit;  // a write-back of the line is chosen or outstanding
    logic [TRK_W-1:0] victim_trk;
    logic victim_captured;  // victim data is in the line buffer
    logic own_entry;  // the looking tracker holds the line entry
  } lgn_cam_rsp_t;

  // Maintenance operation through the tag pipeline's maintenance slot
  typedef struct packed {
    lgn_tp_op_e op;
    logic [LINE_ADDR_W-1:0] line;  // set for sweeps, clean and invalidate by set, line by address
    logic [WAY_W-1:0] way;
    logic by_addr;  // match the line's tag instead of walking one way
    logic by_part;  // act only on a line owned by part
    logic drain;  // act only while part is over its quota
    logic revisit;  // issued again from the revisit queue
    logic [PART_W-1:0] part;
    logic [TRK_W-1:0] trk;  // maintenance tracker of the step, writes back a dirty line
  } lgn_mt_req_t;

  // DATA ARRAY
  typedef enum logic [2:0] {
    DA_RD_HIT    = 3'd0,  // beats to the slice response
    DA_RD_VICTIM = 3'd1,  // both beats to the tracker's victim line
    DA_WR_HIT    = 3'd2,  // strobed bytes from the request line
    DA_WR_FILL   = 3'd3,  // merged line from the request line
    DA_RD_SCRUB  = 3'd4   // read, correct in place, log
  } lgn_da_op_e;

  typedef struct packed {
    lgn_da_op_e op;
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_W-1:0] way;
    logic [NUM_BEATS-1:0] beats;
    logic [TRK_W-1:0] trk;
    logic [PORT_W-1:0] port;
    logic [RID_W-1:0] rid;
  } lgn_da_req_t;

  typedef struct packed {
    lgn_da_op_e op;
    logic [TRK_W-1:0] trk;
    logic [BEAT_W-1:0] beat;
  } lgn_da_done_t;

  // LINE BUFFER
  typedef enum logic {
    LB_REQ = 1'b0,  // request line
    LB_VIC = 1'b1   // victim line
  } lgn_lb_kind_e;

  typedef struct packed {
    lgn_lb_kind_e src;
    logic [TRK_W-1:0] trk;
    logic [BEAT_W-1:0] beat;
  } lgn_lbuf_rd_t;

  // Beat data read from the line buffer
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [WORDS_PER_BEAT-1:0] poison;  // per 64-bit word
  } lgn_lbuf_beat_t;

  // Response served from a line in the buffer
  typedef struct packed {
    lgn_lb_kind_e src;
    logic [TRK_W-1:0] holder;  // tracker whose line is read
    logic [TRK_W-1:0] trk;  // tracker that owns the response
    logic [NUM_BEATS-1:0] beats;
    logic [PORT_W-1:0] port;
    logic [RID_W-1:0] rid;
  } lgn_lbuf_rsp_req_t;

  // Fill beat from memory into the request line
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic poison;  // RUSER, every word of the beat
    logic err;
  } lgn_fill_beat_t;

  // Victim beat from the data array into the victim line
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic [WORDS_PER_BEAT-1:0] poison;  // per 64-bit word
  } lgn_vic_beat_t;

  // MEMORY REQUESTS FROM TRACKERS
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [LINE_ADDR_W-1:0] line;
  } lgn_mem_rd_t;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [LINE_ADDR_W-1:0] line;
    lgn_lb_kind_e src;  // victim line with full strobes, or request line with its strobes
  } lgn_mem_wr_t;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic err;
  } lgn_mem_done_t;

  // REGISTER MAP (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_GEOMETRY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PART_BASE = 12'h100;  // stride 0x10
  localparam logic [APB_ADDR_W-1:0] REG_PART_STRIDE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PART_WAYMASK = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PART_QUOTA = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_PART_STASH = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_LO = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_HI = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_REQ_BASE = 12'h300;  // global request record
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SLICE_BASE = 12'h400;  // stride 0x20, CE then UE
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SLICE_STRIDE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SEL = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DATA = 12'h804;

  localparam logic [31:0] LGN_ID_VALUE = 32'h4C47_4E01;

  // FUNCTIONS

  // Slice of a line: bit i is the XOR of the line address bits whose index is i modulo 3.
  // Any three consecutive line address bits map onto independent slice bits, so every
  // power-of-two stride of one line or more visits all eight slices evenly.
  function automatic logic [SLICE_W-1:0] slice_of_line(input logic [LINE_ADDR_W-1:0] line);
    logic [SLICE_W-1:0] slice;
    slice = '0;
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      slice[bit_index%SLICE_W] ^= line[bit_index];
    end
    return slice;
  endfunction

  function automatic logic [SLICE_W-1:0] slice_of_addr(input logic [ADDR_W-1:0] addr);
    return slice_of_line(addr[ADDR_W-1:OFFSET_W]);
  endfunction

  // Monitor sets. The low nine set bits pick the partition, and a set with more than
  // 512 sets is a monitor set only when its upper bits equal a fold of its low nine
  // bits, so exactly 32 sets per partition monitor and every set bit takes part.
  // Below 512 sets every set monitors the partition of its zero-extended index.
  function automatic logic [PART_W-1:0] monitor_part(input logic [8:0] low);
    return low[3:0] ^ low[7:4] ^ {3'b000, low[8]};
  endfunction

  function automatic logic is_monitor_set(input logic [31:0] set, input int unsigned set_bits);
    logic [31:0] fold;
    int unsigned upper_bits;
    if (set_bits <= 9) return 1'b1;
    upper_bits = set_bits - 9;
    fold = '0;
    for (int unsigned bit_index = 0; bit_index < 9; bit_index++) begin
      fold[bit_index%upper_bits] ^= set[bit_index];
    end
    return (set >> 9) == fold;
  endfunction

  function automatic lgn_class_e class_of_opcode(input logic [OPC_W-1:0] opcode);
    return (opcode == OPC_READ) ? CLS_READ : CLS_WRITE;
  endfunction

  function automatic lgn_req_decode_t decode_of_header(
      input logic [OFFSET_W-1:0] offset, input logic [LEN_W-1:0] len,
      input logic [OPC_W-1:0] opcode, input logic [PART_ID_W-1:0] part);
    lgn_req_decode_t decode;
    decode.cls = class_of_opcode(opcode);
    decode.opcode_ok = opcode inside {OPC_READ, OPC_WRITE, OPC_STASH};
    decode.end_byte = {1'b0, offset} + {1'b0, len};
    decode.crosses = decode.end_byte[OFFSET_W];
    decode.part_ok = part < PART_ID_W'(NUM_PARTS);
    decode.two_beats = (opcode != OPC_READ) && !offset[OFFSET_W-1] &&
        (decode.end_byte[OFFSET_W:OFFSET_W-1] != '0);
    return decode;
  endfunction

  // Bit of a tracker vector. A slice built with fewer trackers passes its vector
  // zero-extended, so an index at TRACKERS or above reads zero.
  function automatic logic trk_bit(input logic [NUM_TRK-1:0] vec, input logic [TRK_W-1:0] trk);
    return vec[trk];
  endfunction

  // Lowest set way of a way vector, 0 when none is set
  function automatic logic [WAY_W-1:0] lowest_way(input logic [NUM_WAYS-1:0] ways);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int unsigned index = NUM_WAYS; index > 0; index--) begin
      if (ways[index-1]) begin
        way = WAY_W'(index - 1);
      end
    end
    return way;
  endfunction

  // SIZE LIMITS
  // Below 2 * CLASS_RESERVE + 1 trackers a maintenance step could never be admitted, and
  // tracker indices are TRK_W bits.
  localparam int unsigned MIN_TRK = 2 * CLASS_RESERVE + 1;

  // Every build size out of its range, as text, empty for a legal build. A unit that can be
  // built alone passes the sizes it takes and the defaults for the others.
  function automatic string size_problem(input int unsigned sets, input int unsigned ways,
                                         input int unsigned trackers);
    string text;
    text = "";
    if ((sets < 4) || ((sets & (sets - 1)) != 0)) begin
      text = {text, $sformatf("SETS is %0d, and must be a power of two, 4 or more. ", sets)};
    end
    if ((ways < 2) || (ways > NUM_WAYS) || ((ways & (ways - 1)) != 0)) begin
      text = {text, $sformatf("WAYS is %0d, and must be a power of two from 2 to %0d. ", ways,
                              NUM_WAYS)};
    end
    if ((trackers < MIN_TRK) || (trackers > NUM_TRK)) begin
      text = {text, $sformatf("TRACKERS is %0d, and must be %0d to %0d. ", trackers, MIN_TRK,
                              NUM_TRK)};
    end
    return text;
  endfunction

  function automatic logic err_is_request(input lgn_err_code_e code);
    return (code < ERR_TAG_CE) || (code >= ERR_REQ_FRAME);
  endfunction

  function automatic logic err_is_correctable(input lgn_err_code_e code);
    return (code >= ERR_TAG_CE) && (code < ERR_TAG_UE);
  endfunction

  function automatic logic err_is_uncorrectable(input lgn_err_code_e code);
    return (code >= ERR_TAG_UE) && (code < ERR_REQ_FRAME);
  endfunction

endpackage
