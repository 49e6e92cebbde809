// Seeded random source

class tb_rng;

  bit [63:0] state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h6A09_E667_F3BC_C909;
    if (state == 0) state = 64'h1;
    void'(next64());
  endfunction

  // Step the xorshift64* generator
  function bit [63:0] next64();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function bit [31:0] next32();
    bit [63:0] value;
    value = next64();
    return value[63:32];
  endfunction

  // Draw from lo to hi inclusive
  function int unsigned range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next32() % (hi - lo + 1));
  endfunction

  function bit chance(int unsigned percent);
    if (percent >= 100) return 1'b1;
    if (percent == 0) return 1'b0;
    return range(0, 99) < percent;
  endfunction

  function bit [511:0] line();
    bit [511:0] value;
    for (int i = 0; i < 8; i++) value[64*i+:64] = next64();
    return value;
  endfunction

  function bit [63:0] strobes();
    case (range(
        0, 4
    ))
      0: return 64'hFFFF_FFFF_FFFF_FFFF;
      1: return next64();
      2: return 64'h1 << range(0, 63);
      3: return 64'h0000_0000_FFFF_FFFF << (32 * range(0, 1));
      default: return next64() & next64();
    endcase
  endfunction

endclass
