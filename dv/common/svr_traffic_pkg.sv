// ============================================================================
// svr_traffic_pkg.sv : line data of set compressibility
// ============================================================================

package svr_traffic_pkg;

  typedef logic [511:0] line_t;
  typedef logic [63:0]  strb_t;

  typedef enum int {
    KindZero    = 0,
    KindRepeat  = 1,
    KindSmall   = 2,
    KindPointer = 3,
    KindRandom  = 4,
    KindMixed   = 5
  } kind_e;

  // ==========================================================================
  // Random source
  // ==========================================================================
  // xorshift64, one state per generator so that each partition's stream is
  // fixed by its own seed
  function automatic longint unsigned next(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned range(ref longint unsigned state, input int unsigned low,
                                        int unsigned high);
    return low + int'(next(state) % (64'(high - low) + 1));
  endfunction

  function automatic longint unsigned seed_of(int unsigned value);
    longint unsigned state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(value) * 64'h0000_0100_0000_01b3);
    return state == 0 ? 64'd1 : state;
  endfunction

  // ==========================================================================
  // Line data
  // ==========================================================================
  function automatic line_t random_line(ref longint unsigned state);
    line_t line;
    for (int word = 0; word < 8; word++) line[64*word+:64] = next(state);
    return line;
  endfunction

  // Small integers: 8-byte or 4-byte elements near a common base, which hits
  // the base-plus-delta forms with 1- and 2-byte deltas
  function automatic line_t small_line(ref longint unsigned state);
    line_t           line;
    int unsigned     shape = range(state, 0, 3);
    longint unsigned base  = next(state) & 64'hffff;
    int unsigned     span  = shape[0] ? 100 : 20000;
    if (shape < 2) begin
      for (int word = 0; word < 8; word++) line[64*word+:64] = base + range(state, 0, span);
    end else begin
      for (int word = 0; word < 16; word++) line[32*word+:32] = 32'(base) + range(state, 0, span);
    end
    return line;
  endfunction

  // Pointers into one heap area: 8-byte elements sharing their upper bits
  function automatic line_t pointer_line(ref longint unsigned state);
    line_t           line;
    longint unsigned heap = 64'h0000_7f00_0000_0000 | ((next(state) & 64'hff_ffff) << 12);
    int unsigned     span = range(state, 0, 1) == 0 ? 30000 : 2000000;
    for (int word = 0; word < 8; word++) begin
      line[64*word+:64] = heap + (64'(range(state, 0, span)) & ~64'h7);
    end
    if (range(state, 0, 3) == 0) line[64*range(state, 0, 7)+:64] = 0;
    return line;
  endfunction

  function automatic line_t repeat_line(ref longint unsigned state);
    line_t           line;
    longint unsigned value = next(state);
    for (int word = 0; word < 8; word++) line[64*word+:64] = value;
    return line;
  endfunction

  function automatic line_t make_line(kind_e kind, ref longint unsigned state);
    kind_e pick = kind;
    if (kind == KindMixed) pick = kind_e'(range(state, 0, 4));
    case (pick)
      KindZero:    return '0;
      KindRepeat:  return repeat_line(state);
      KindSmall:   return small_line(state);
      KindPointer: return pointer_line(state);
      default:     return random_line(state);
    endcase
  endfunction

  // Strobes: full, or a random subset (never empty)
  function automatic strb_t make_strb(ref longint unsigned state, input int unsigned partial_pct);
    strb_t strb;
    if (range(state, 0, 99) >= partial_pct) return '1;
    case (range(state, 0, 3))
      0:       strb = 64'h0000_0000_ffff_ffff << (32 * range(state, 0, 1));
      1:       strb = 64'hff << (8 * range(state, 0, 7));
      default: strb = next(state);
    endcase
    if (strb == '0) strb = 64'h1;
    return strb;
  endfunction

endpackage
