// Memory contents shared by the eight memory models. A line never written reads as a
// fixed function of the seed and its address.
class lgn_memory_image;
  typedef logic [lgn_pkg::LINE_ADDR_W-1:0] line_addr_t;

  lgn_line lines[line_addr_t];
  bit [63:0] salt;

  function new(bit [63:0] seed_value);
    salt = seed_value * 64'hD6E8_FEB8_6659_FD93 + 64'h1234_5678;
  endfunction

  function byte unsigned initial_byte(line_addr_t line, int unsigned index);
    bit [63:0] mix = {18'b0, line} ^ salt ^ (64'(index) << 50);
    mix ^= mix >> 33;
    mix *= 64'hFF51_AFD7_ED55_8CCD;
    mix ^= mix >> 29;
    return mix[7:0];
  endfunction

  function lgn_line get(line_addr_t line);
    if (!lines.exists(line)) begin
      lgn_line fresh = new();
      for (int index = 0; index < 64; index++) fresh.data[index] = initial_byte(line, index);
      lines[line] = fresh;
    end
    return lines[line];
  endfunction

  function bit beat_poisoned(line_addr_t line, int unsigned beat);
    lgn_line entry = get(line);
    return entry.beat_poisoned(beat);
  endfunction

  function void poison_beat(line_addr_t line, int unsigned beat, bit value);
    lgn_line entry = get(line);
    for (int word = 0; word < 4; word++) entry.poison[beat*4+word] = value;
  endfunction

  function byte unsigned read_byte(logic [lgn_pkg::ADDR_W-1:0] addr);
    lgn_line entry = get(addr[lgn_pkg::ADDR_W-1:lgn_pkg::OFFSET_W]);
    return entry.data[addr[5:0]];
  endfunction

  // One AXI write beat with its strobes and WUSER poison
  function void write_beat(line_addr_t line, int unsigned beat, logic [lgn_pkg::DATA_W-1:0] wdata,
                           logic [lgn_pkg::STRB_W-1:0] strobe, bit poison);
    lgn_line entry = get(line);
    for (int index = 0; index < 32; index++) begin
      if (strobe[index]) entry.data[beat*32+index] = wdata[index*8+:8];
    end
    // A beat with no strobe writes nothing, its WUSER included
    if (poison && |strobe) begin
      for (int word = 0; word < 4; word++) entry.poison[beat*4+word] = 1'b1;
    end else if (!poison && &strobe) begin
      for (int word = 0; word < 4; word++) entry.poison[beat*4+word] = 1'b0;
    end
  endfunction

  function logic [lgn_pkg::DATA_W-1:0] beat_data(line_addr_t line, int unsigned beat);
    lgn_line entry = get(line);
    logic [lgn_pkg::DATA_W-1:0] value;
    for (int index = 0; index < 32; index++) value[index*8+:8] = entry.data[beat*32+index];
    return value;
  endfunction
endclass
