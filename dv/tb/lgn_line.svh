class lgn_line;
  byte unsigned data[64];
  bit poison[8];  // per 64-bit word

  function lgn_line copy();
    lgn_line other = new();
    other.data   = data;
    other.poison = poison;
    return other;
  endfunction

  function bit beat_poisoned(int unsigned beat);
    for (int word = 0; word < 4; word++) if (poison[beat*4+word]) return 1'b1;
    return 1'b0;
  endfunction

  // Request write of one line; poison follows the rules for strobed words
  function void apply_write(const ref bit strobe[64], const ref byte unsigned wdata[64],
                            input bit beat_poison[2]);
    for (int word = 0; word < 8; word++) begin
      int unsigned written = 0;
      for (int index = 0; index < 8; index++) begin
        if (strobe[word*8+index]) begin
          data[word*8+index] = wdata[word*8+index];
          written++;
        end
      end
      if (written != 0 && beat_poison[word/4]) poison[word] = 1'b1;
      else if (written == 8) poison[word] = 1'b0;
    end
  endfunction
endclass
