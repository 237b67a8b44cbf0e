// Every random choice of the bench goes through this generator, so a seed gives the
// same run on any simulator.
class lgn_random;
  static bit [63:0] state = 64'h9E37_79B9_7F4A_7C15;

  static function void seed(longint unsigned value);
    state = 64'h9E37_79B9_7F4A_7C15 ^ (value * 64'hBF58_476D_1CE4_E5B9);
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  // xorshift64*
  static function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  static function int unsigned value32();
    bit [63:0] word = next();
    return word[63:32];
  endfunction

  // Uniform in [low, high]
  static function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (value32() % (high - low + 1));
  endfunction

  static function bit percent(int unsigned chance);
    if (chance >= 100) return 1'b1;
    if (chance == 0) return 1'b0;
    return (value32() % 100) < chance;
  endfunction
endclass
