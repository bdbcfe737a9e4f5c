// FORMATS
typedef bit [31:0] f32_t;
typedef bit [15:0] bf16_t;

localparam f32_t F32_QNAN = 32'h7fc0_0000;
localparam bf16_t BF16_QNAN = 16'h7fc0;
localparam f32_t F32_PINF = 32'h7f80_0000;
localparam f32_t F32_NINF = 32'hff80_0000;
localparam f32_t F32_ONE = 32'h3f80_0000;

function automatic bit f32_is_nan(f32_t a);
  return a[30:23] == 8'hff && a[22:0] != 0;
endfunction

function automatic bit f32_is_inf(f32_t a);
  return a[30:23] == 8'hff && a[22:0] == 0;
endfunction

function automatic bit f32_is_zero(f32_t a);
  return a[30:23] == 0;
endfunction

// Subnormal inputs are read as zero of the same sign.
function automatic f32_t f32_daz(f32_t a);
  return (a[30:23] == 0) ? {a[31], 31'b0} : a;
endfunction

// ROUNDING
// Rounds (-1)^s * mag * 2^e to a significand of prec bits, nearest even, with an
// unbounded exponent, then flushes below 2^-126 and overflows past the largest finite
// value. The exponent field width is 8 bits for both FP32 and BF16.
function automatic bit [31:0] fp_round(bit s, bit [127:0] mag, int e, int prec);
  int msb;
  int shift;
  int biased;
  bit [127:0] sig;
  bit [127:0] rem;
  bit [127:0] half;
  bit [31:0] result;
  if (mag == 0) return {s, 31'b0};
  msb = 127;
  while (!mag[msb]) msb--;
  if (msb > prec - 1) begin
    shift = msb - (prec - 1);
    sig   = mag >> shift;
    rem   = mag & ((128'd1 << shift) - 1);
    half  = 128'd1 << (shift - 1);
    if (rem > half || (rem == half && sig[0])) sig = sig + 1;
    if (sig[prec]) begin
      sig = sig >> 1;
      msb++;
    end
  end else begin
    sig = mag << ((prec - 1) - msb);
  end
  biased = msb + e + 127;
  if (biased <= 0) return {s, 31'b0};
  if (biased >= 255) return {s, 8'hff, 23'b0};
  result = {s, biased[7:0], 23'b0};
  result[22:0] = 23'((sig & ((128'd1 << (prec - 1)) - 1)) << (24 - prec));
  return result;
endfunction

function automatic f32_t f32_round(bit s, bit [127:0] mag, int e);
  return fp_round(s, mag, e, 24);
endfunction

function automatic bit [23:0] f32_sig(f32_t a);
  return {1'b1, a[22:0]};
endfunction

function automatic int f32_exp(f32_t a);  // weight of the significand LSB
  return int'(a[30:23]) - 150;
endfunction

// FP32 ARITHMETIC
function automatic f32_t f32_add(f32_t a_in, f32_t b_in);
  f32_t a = f32_daz(a_in);
  f32_t b = f32_daz(b_in);
  int ea;
  int eb;
  int diff;
  bit [127:0] ma;
  bit [127:0] mb;
  bit [127:0] lost;
  if (f32_is_nan(a) || f32_is_nan(b)) return F32_QNAN;
  if (f32_is_inf(a) && f32_is_inf(b)) return (a[31] != b[31]) ? F32_QNAN : a;
  if (f32_is_inf(a)) return a;
  if (f32_is_inf(b)) return b;
  if (f32_is_zero(a) && f32_is_zero(b)) return {a[31] & b[31], 31'b0};
  if (f32_is_zero(a)) return b;
  if (f32_is_zero(b)) return a;

  // Larger exponent first
  if (a[30:23] < b[30:23]) begin
    f32_t t = a;
    a = b;
    b = t;
  end
  ea   = f32_exp(a);
  eb   = f32_exp(b);
  diff = ea - eb;
  ma   = 128'(f32_sig(a)) << 64;
  mb   = 128'(f32_sig(b)) << 64;
  if (diff > 100) begin
    mb = 1;
  end else if (diff > 0) begin
    lost = mb & ((128'd1 << diff) - 1);
    mb   = (mb >> diff) | 128'(lost != 0);
  end

  if (a[31] == b[31]) return f32_round(a[31], ma + mb, ea - 64);
  if (ma == mb) return 32'h0;
  if (ma > mb) return f32_round(a[31], ma - mb, ea - 64);
  return f32_round(b[31], mb - ma, ea - 64);
endfunction

function automatic f32_t f32_mul(f32_t a_in, f32_t b_in);
  f32_t a = f32_daz(a_in);
  f32_t b = f32_daz(b_in);
  bit   s = a[31] ^ b[31];
  if (f32_is_nan(a) || f32_is_nan(b)) return F32_QNAN;
  if (f32_is_inf(a) || f32_is_inf(b)) begin
    if (f32_is_zero(a) || f32_is_zero(b)) return F32_QNAN;
    return {s, 8'hff, 23'b0};
  end
  if (f32_is_zero(a) || f32_is_zero(b)) return {s, 31'b0};
  return f32_round(s, 128'(f32_sig(a)) * 128'(f32_sig(b)), f32_exp(a) + f32_exp(b));
endfunction

// Ordering key of a non-NaN value, with both zeros equal.
function automatic longint f32_key(f32_t a);
  longint mag = longint'(a[30:0]);
  if (a[30:23] == 0) return 0;
  return a[31] ? -mag : mag;
endfunction

function automatic f32_t f32_max(f32_t a_in, f32_t b_in);
  f32_t a = f32_daz(a_in);
  f32_t b = f32_daz(b_in);
  if (f32_is_nan(a) || f32_is_nan(b)) return F32_QNAN;
  if (f32_is_zero(a) && f32_is_zero(b)) return {a[31] & b[31], 31'b0};
  return (f32_key(a) >= f32_key(b)) ? a : b;
endfunction

// CONVERSIONS
function automatic bf16_t f32_to_bf16(f32_t a_in);
  f32_t a = f32_daz(a_in);
  bit [31:0] r;
  if (f32_is_nan(a)) return BF16_QNAN;
  if (f32_is_inf(a) || f32_is_zero(a)) return a[31:16];
  r = fp_round(a[31], 128'(f32_sig(a)), f32_exp(a), 8);
  return r[31:16];
endfunction

function automatic f32_t bf16_to_f32(bf16_t b);
  if (b[14:7] == 0) return {b[15], 31'b0};
  if (b[14:7] == 8'hff && b[6:0] != 0) return F32_QNAN;
  return {b, 16'b0};
endfunction

function automatic bf16_t e4m3_to_bf16(bit [7:0] c);
  int e = int'(c[6:3]);
  int m = int'(c[2:0]);
  bit [31:0] r;
  if (c[6:0] == 7'h7f) return BF16_QNAN;
  if (e == 0 && m == 0) return {c[7], 15'b0};
  if (e == 0) r = fp_round(c[7], 128'(m), -9, 8);
  else r = fp_round(c[7], 128'(8 + m), e - 7 - 3, 8);
  return r[31:16];
endfunction

function automatic bf16_t int8_to_bf16(bit [7:0] c);
  int v = int'($signed(c));
  bit [31:0] r;
  if (v == 0) return 16'h0;
  r = fp_round(v < 0, 128'((v < 0) ? -v : v), 0, 8);
  return r[31:16];
endfunction

// KV element i of a token in the given format, as BF16.
function automatic bf16_t kv_elem(bit [7:0] bytes[], int offset, int i, int fmt);
  case (fmt)
    0: return {bytes[offset+2*i+1], bytes[offset+2*i]};
    1: return e4m3_to_bf16(bytes[offset+i]);
    default: return int8_to_bf16(bytes[offset+i]);
  endcase
endfunction

// ALU FUNCTIONS
function automatic f32_t f32_ceil(f32_t a_in);
  f32_t a = f32_daz(a_in);
  int unb;
  int frac_bits;
  bit [23:0] sig;
  bit [23:0] mask;
  if (f32_is_nan(a)) return F32_QNAN;
  if (f32_is_inf(a) || f32_is_zero(a)) return a;
  unb = int'(a[30:23]) - 127;
  if (unb >= 23) return a;
  if (unb < 0) return a[31] ? 32'h8000_0000 : F32_ONE;
  frac_bits = 23 - unb;
  sig = f32_sig(a);
  mask = (24'd1 << frac_bits) - 1;
  if ((sig & mask) == 0) return a;
  sig = sig & ~mask;
  if (!a[31]) return f32_round(1'b0, 128'(sig) + (128'd1 << frac_bits), f32_exp(a));
  return f32_round(1'b1, 128'(sig), f32_exp(a));
endfunction

function automatic int exp2_table(int i);
  real v = 2.0 ** (real'(i) / 64.0) * 8388608.0;
  return int'($floor(v + 0.5));
endfunction

function automatic int recip_table(int i);
  real v = 16777216.0 / (1.0 + real'(i) / 128.0);
  return int'($floor(v + 0.5));
endfunction

function automatic f32_t f32_exp2(f32_t y_in);
  f32_t y = f32_daz(y_in);
  longint big;
  longint f_int;
  longint me;
  longint f;
  longint i;
  longint r;
  longint u;
  longint v;
  longint p;
  longint m;
  int shift;
  if (f32_is_nan(y)) return F32_QNAN;
  if (f32_key(y) >= f32_key(32'h4300_0000)) return F32_PINF;
  if (f32_key(y) < f32_key(32'hc2fc_0000)) return 32'h0;
  if (f32_is_zero(y)) begin
    f_int = 0;
  end else begin
    // floor(y * 2^16) with y = sig * 2^(exp - 150)
    big   = longint'(f32_sig(y));
    shift = f32_exp(y) + 16;
    if (shift >= 0) begin
      f_int = big <<< shift;
      if (y[31]) f_int = -f_int;
    end else if (shift < -40) begin
      // Below 2^-16 in magnitude the floor is 0 or -1.
      f_int = y[31] ? -1 : 0;
    end else if (!y[31]) begin
      f_int = big >>> (-shift);
    end else begin
      f_int = -((big + (longint'(1) <<< (-shift)) - 1) >>> (-shift));
    end
  end
  me = f_int >>> 16;
  f  = f_int & 64'hffff;
  i  = f >> 10;
  r  = f & 10'h3ff;
  u  = (r * 11629080) >> 16;
  v  = (u * u) >> 25;
  p  = (longint'(1) << 24) + u + v;
  m  = (longint'(exp2_table(int'(i))) * p) >> 24;
  if (m > (longint'(1) << 24) - 1) m = (longint'(1) << 24) - 1;
  return {1'b0, 8'(me + 127), 23'(m - (longint'(1) << 23))};
endfunction

function automatic f32_t f32_recip(f32_t x_in);
  f32_t   x = f32_daz(x_in);
  longint ex;
  longint mant;
  longint i;
  longint r;
  longint rt;
  longint w;
  longint q;
  longint y;
  longint be;
  if (f32_is_nan(x)) return F32_QNAN;
  if (f32_is_zero(x)) return {x[31], 8'hff, 23'b0};
  if (f32_is_inf(x)) return {x[31], 31'b0};
  ex = longint'(x[30:23]);
  mant = longint'(x[22:0]);
  i = mant >> 16;
  r = mant & 16'hffff;
  rt = longint'(recip_table(int'(i)));
  w = (r * rt) >> 23;
  q = (w * w) >> 24;
  y = (rt * ((longint'(1) << 24) - w + q)) >> 24;
  if (y >= (longint'(1) << 24)) begin
    be = 254 - ex;
    if (be <= 0) return {x[31], 31'b0};
    return {x[31], 8'(be), 23'b0};
  end
  if (y < (longint'(1) << 23)) y = longint'(1) << 23;
  be = 253 - ex;
  if (be <= 0) return {x[31], 31'b0};
  return {x[31], 8'(be), 23'(y - (longint'(1) << 23))};
endfunction

// Accumulator times 2^k by exponent adjustment.
function automatic f32_t f32_scale2(f32_t a_in, int k);
  f32_t a = f32_daz(a_in);
  int   be;
  if (f32_is_nan(a) || f32_is_inf(a) || f32_is_zero(a)) return a;
  be = int'(a[30:23]) + k;
  if (be <= 0) return {a[31], 31'b0};
  if (be >= 255) return {a[31], 8'hff, 23'b0};
  return {a[31], 8'(be), a[22:0]};
endfunction

// Rescale exponent of an FP32 element, truncated toward zero and clamped.
function automatic int rescale_exponent(f32_t a_in);
  f32_t a = f32_daz(a_in);
  int unb;
  longint mag;
  if (f32_is_nan(a) || f32_is_zero(a)) return 0;
  if (f32_is_inf(a)) return a[31] ? -255 : 255;
  unb = int'(a[30:23]) - 127;
  if (unb < 0) return 0;
  if (unb >= 8) return a[31] ? -255 : 255;
  mag = longint'(f32_sig(a)) >> (23 - unb);
  if (mag > 255) mag = 255;
  return a[31] ? -int'(mag) : int'(mag);
endfunction

// QK GROUP SUM
// Block-aligned sum of the products of one element group, 30-bit truncation.
function automatic f32_t qk_group_sum(bf16_t q[], bf16_t k[]);
  int n = q.size();
  int x[];
  int big_x;
  longint aligned;
  longint sum;
  int shift;
  bit any;
  x = new[n];
  any = 0;
  big_x = -100000;
  for (int i = 0; i < n; i++) begin
    if (q[i][14:7] == 8'hff || k[i][14:7] == 8'hff) return F32_QNAN;
  end
  for (int i = 0; i < n; i++) begin
    if (q[i][14:7] == 0 || k[i][14:7] == 0) continue;
    x[i] = int'(q[i][14:7]) + int'(k[i][14:7]) - 268;
    if (!any || x[i] > big_x) big_x = x[i];
    any = 1;
  end
  if (!any) return 32'h0;
  sum = 0;
  for (int i = 0; i < n; i++) begin
    longint mprod;
    if (q[i][14:7] == 0 || k[i][14:7] == 0) continue;
    mprod = longint'({1'b1, q[i][6:0]}) * longint'({1'b1, k[i][6:0]});
    shift = x[i] - big_x + 14;
    if (shift >= 0) aligned = mprod <<< shift;
    else if (shift > -40) aligned = mprod >>> (-shift);
    else aligned = 0;
    sum += (q[i][15] ^ k[i][15]) ? -aligned : aligned;
  end
  if (sum == 0) return 32'h0;
  if (sum < 0) return f32_round(1'b1, 128'(-sum), big_x - 14);
  return f32_round(1'b0, 128'(sum), big_x - 14);
endfunction

// QUANTIZE ON WRITE
// One output byte of QSCATTER from a BF16 source element and the BF16 multiplier. The exact
// product is rounded once, and saturated is set for a NaN or infinite product or a rounded
// value beyond the format's largest in magnitude.
function automatic bit [7:0] quantize(bf16_t a, bf16_t m, int fmt, output bit saturated);
  bit sign = a[15] ^ m[15];
  bit a_zero = a[14:7] == 0;
  bit m_zero = m[14:7] == 0;
  bit a_inf = a[14:7] == 8'hff && a[6:0] == 0;
  bit m_inf = m[14:7] == 8'hff && m[6:0] == 0;
  bit a_nan = a[14:7] == 8'hff && a[6:0] != 0;
  bit m_nan = m[14:7] == 8'hff && m[6:0] != 0;
  longint mag;
  int e;  // weight of the product's LSB
  saturated = 0;

  // Special operands
  if (a_nan || m_nan || (a_inf && m_zero) || (m_inf && a_zero)) begin
    saturated = 1;
    return (fmt == KV_INT8) ? 8'h00 : 8'h7f;
  end
  if (a_inf || m_inf) begin
    saturated = 1;
    if (fmt == KV_INT8) return sign ? 8'h81 : 8'h7f;
    return {sign, 7'h7e};
  end
  if (a_zero || m_zero) return (fmt == KV_INT8) ? 8'h00 : {sign, 7'h00};

  mag = longint'({1'b1, a[6:0]}) * longint'({1'b1, m[6:0]});
  e   = int'(a[14:7]) + int'(m[14:7]) - 268;
  if (fmt == KV_INT8) return quantize_int8(sign, mag, e, saturated);
  return quantize_e4m3(sign, mag, e, saturated);
endfunction

// Rounds mag * 2^-shift to an integer, nearest even.
function automatic longint round_shift(longint mag, int shift);
  longint whole;
  longint rest;
  longint half;
  if (shift <= 0) return mag <<< (-shift);
  if (shift > 40) return 0;
  whole = mag >>> shift;
  rest  = mag & ((longint'(1) <<< shift) - 1);
  half  = longint'(1) <<< (shift - 1);
  if (rest > half || (rest == half && whole[0])) whole++;
  return whole;
endfunction

function automatic bit [7:0] quantize_int8(bit sign, longint mag, int e, output bit saturated);
  longint value;
  saturated = 0;

  // The significand product is at least 2^14, so from 2^-7 up the value is past 127.
  if (e >= -7) begin
    saturated = 1;
    return sign ? 8'h81 : 8'h7f;
  end
  value = round_shift(mag, -e);
  if (value > 127) begin
    saturated = 1;
    value = 127;
  end
  return sign ? 8'(-value) : 8'(value);
endfunction

function automatic bit [7:0] quantize_e4m3(bit sign, longint mag, int e, output bit saturated);
  int msb = 15;
  int top;
  int quantum;
  longint steps;
  saturated = 0;
  while (!mag[msb]) msb--;
  top = msb + e;  // exponent of the leading bit

  // Subnormal results are steps of 2^-9, and a step count of 8 is the smallest normal
  if (top < -6) begin
    steps = round_shift(mag, -9 - e);
    return {sign, 7'(steps)};
  end

  // Normal results keep four significant bits
  quantum = top - 3;
  steps = round_shift(mag, quantum - e);
  if (steps == 16) begin
    steps = 8;
    top++;
  end
  if (top > 8 || (top == 8 && steps > 14)) begin
    saturated = 1;
    return {sign, 7'h7e};
  end
  return {sign, 4'(top + 7), 3'(steps - 8)};
endfunction
