// ============================================================================
// svr_line_gen.svh : test lines of set compressibility
// ============================================================================

`ifndef SVR_LINE_GEN_SVH
`define SVR_LINE_GEN_SVH

typedef enum int {
  FamZero,
  FamRepeat,
  FamSmall,
  FamPointer,
  FamRandom,
  FamCount
} line_family_e;

function automatic bit [63:0] rand64();
  return {$urandom(), $urandom()};
endfunction

// Element j of size k bytes, little-endian
function automatic bit [511:0] put_elem(bit [511:0] line, int k, int j, bit [63:0] value);
  for (int b = 0; b < k; b++) begin
    line[8*(k*j+b)+:8] = value[8*b+:8];
  end
  return line;
endfunction

// A signed delta that fits in d bytes, or any value for d = 8
function automatic bit [63:0] rand_delta(int d);
  bit [63:0] value;
  value = rand64();
  if (d >= 8) return value;
  // sign-extend the low 8d bits
  return 64'(signed'(value << (64 - 8 * d)) >>> (64 - 8 * d));
endfunction

// Base plus deltas of one width over elements of size k
function automatic bit [511:0] line_base_delta(int k, int d, bit [63:0] base);
  bit [511:0] line;
  line = '0;
  for (int j = 0; j < 64 / k; j++) begin
    line = put_elem(line, k, j, (j == 0) ? base : base + rand_delta(d));
  end
  return line;
endfunction

function automatic bit [511:0] gen_line(line_family_e family);
  bit [511:0] line;
  int k;
  int d;
  unique case (family)
    FamZero:   line = '0;
    FamRepeat: line = {8{rand64()}};
    FamSmall: begin
      // small integers of 2, 4 or 8 bytes, deltas of 1, 2 or 4 bytes
      k = 2 << $urandom_range(0, 2);
      d = 1 << $urandom_range(0, 2);
      if (d >= k) d = k / 2;
      line = line_base_delta(k, d, rand_delta($urandom_range(1, 2)));
    end
    FamPointer: begin
      // 8-byte pointers into one heap region
      d = 1 << $urandom_range(0, 3);
      line = line_base_delta(8, d, {16'h0000, 16'h7f00 | 16'($urandom_range(0, 255)), $urandom()});
    end
    default:   line = {16{$urandom()}};
  endcase
  return line;
endfunction

`endif
