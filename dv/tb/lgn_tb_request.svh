class lgn_tb_request;
  typedef logic [lgn_pkg::LINE_ADDR_W-1:0] line_addr_t;

  static int unsigned created = 0;
  int unsigned serial;

  // HEADER
  logic [lgn_pkg::ADDR_W-1:0] addr;
  int unsigned len;
  logic [lgn_pkg::OPC_W-1:0] opcode;
  int unsigned part;

  // WRITE DATA
  byte unsigned data[64];
  bit strobe[64];
  bit beat_poison[2];
  bit raw_strobes;  // keep strobes outside the byte range

  // FRAMING
  int unsigned transfers;  // sent in place of the legal transfer count when nonzero
  bit misframe_credited;  // use that count only when resent with credited set

  // CHECKING
  bit force_credited;
  bit expect_error;
  longint not_before = -1;  // first cycle in which the request may be offered
  longint resend_offset = -1;  // credited resend offered this many cycles after its grant
  bit check = 1'b1;
  bit allow_error;  // set by the model when a memory error may reach this request
  bit answer_overdue;  // already failed for a late RETRY or ERROR

  // RESULTS
  bit done;
  bit dropped;  // lost to a reset
  lgn_pkg::lgn_rsp_type_e rtype;
  byte unsigned rdata[64];
  bit rpoison[2];
  int unsigned beats_received;
  int unsigned rid;
  int unsigned port;
  int unsigned retries;
  bit credited;
  longint grant_cycle = -1;  // pulse of the grant that the credited attempt spends
  longint send_cycle = -1;
  longint stalls_at_send;
  longint offer_cycle = -1;  // this attempt first offered
  longint accept_cycle = -1;  // this attempt's header handshake
  longint stalls_at_accept;
  longint retry_cycle = -1;
  bit unaccepted_reported;
  longint first_beat_cycle = -1;
  longint done_cycle = -1;

  // MODEL STATE
  lgn_line snapshot;  // expected line when first sent

  function new();
    serial = created++;
  endfunction

  static function lgn_tb_request make(logic [lgn_pkg::OPC_W-1:0] opcode,
                                      logic [lgn_pkg::ADDR_W-1:0] addr, int unsigned len,
                                      int unsigned part);
    lgn_tb_request request = new();
    request.opcode = opcode;
    request.addr = addr;
    request.len = len;
    request.part = part;
    if (opcode != lgn_pkg::OPC_READ) begin
      for (int index = 0; index < 64; index++) begin
        request.data[index]   = 8'(lgn_random::value32());
        request.strobe[index] = request.in_range(index);
      end
    end
    request.expect_error = !request.legal_header();
    return request;
  endfunction

  static function lgn_tb_request make_read(logic [lgn_pkg::ADDR_W-1:0] addr, int unsigned len,
                                           int unsigned part);
    return make(lgn_pkg::OPC_READ, addr, len, part);
  endfunction

  static function lgn_tb_request make_write(logic [lgn_pkg::ADDR_W-1:0] addr, int unsigned len,
                                            int unsigned part);
    return make(lgn_pkg::OPC_WRITE, addr, len, part);
  endfunction

  static function lgn_tb_request make_stash(logic [lgn_pkg::ADDR_W-1:0] addr, int unsigned len,
                                            int unsigned part);
    return make(lgn_pkg::OPC_STASH, addr, len, part);
  endfunction

  // GEOMETRY
  function int unsigned offset();
    return int'(addr[5:0]);
  endfunction

  function bit crosses_line();
    return offset() + len > 63;
  endfunction

  function bit in_range(int unsigned index);
    return index >= offset() && index <= offset() + len;
  endfunction

  function int unsigned first_beat();
    return offset() / 32;
  endfunction

  function int unsigned last_beat();
    int unsigned end_byte = offset() + len;
    if (end_byte > 63) end_byte = 63;
    return end_byte / 32;
  endfunction

  function int unsigned beat_count();
    return last_beat() - first_beat() + 1;
  endfunction

  function bit has_data();
    return opcode == lgn_pkg::OPC_WRITE || opcode == lgn_pkg::OPC_STASH;
  endfunction

  function bit is_write();
    return opcode == lgn_pkg::OPC_WRITE || opcode == lgn_pkg::OPC_STASH;
  endfunction

  function bit full_line();
    if (!is_write()) return 1'b0;
    for (int index = 0; index < 64; index++) if (!strobe[index] || !in_range(index)) return 1'b0;
    return 1'b1;
  endfunction

  function bit legal_header();
    return (opcode == lgn_pkg::OPC_READ || opcode == lgn_pkg::OPC_WRITE ||
            opcode == lgn_pkg::OPC_STASH) && !crosses_line() && part < 16 && !force_credited;
  endfunction

  function line_addr_t line();
    return addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W];
  endfunction

  function int unsigned slice();
    return int'(lgn_pkg::slice_of_line(line()));
  endfunction

  function int unsigned cls();
    return (opcode == lgn_pkg::OPC_READ) ? 0 : 1;
  endfunction

  // Bytes this request writes, after the range and strobe rules
  function bit writes_byte(int unsigned index);
    if (!is_write() || !legal_header()) return 1'b0;
    return strobe[index] && (raw_strobes ? 1'b1 : in_range(index)) && in_range(index);
  endfunction

  function string describe();
    return $sformatf(
        "request %0d port %0d rid %0d op %0h addr %h len %0d part %0d",
        serial,
        port,
        rid,
        opcode,
        addr,
        len,
        part
    );
  endfunction
endclass
