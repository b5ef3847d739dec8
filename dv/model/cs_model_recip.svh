// Reciprocal: table seed and Newton steps, bit for bit

typedef struct packed {
  logic        zero;
  logic [6:0]  exp;
  logic [23:0] mant;
} cs_model_recip_t;

function automatic logic [15:0] cs_model_seed(int unsigned index);
  longint unsigned quotient;
  quotient = (64'd1 << 33) / (64'd65536 + 64'(256 * index) + 64'd127);
  return 16'((quotient + 1) >> 1);
endfunction

function automatic int unsigned cs_model_log2(logic [63:0] x);
  for (int b = 63; b > 0; b--) if (x[b]) return b;
  return 0;
endfunction

// Mantissa of width bits with the leading one at the top, low bits truncated
function automatic longint unsigned cs_model_mantissa(logic [63:0] x, int unsigned e,
                                                      int unsigned width);
  if (e >= width - 1) return 64'(x >> (e - (width - 1)));
  return 64'(x << ((width - 1) - e));
endfunction

// Narrow variant, 16-bit mantissa, one Newton step
function automatic cs_model_recip_t cs_model_recip16(logic [63:0] x);
  cs_model_recip_t res;
  longint unsigned m;
  longint unsigned y0;
  longint unsigned p;
  longint signed r;
  longint signed c;
  longint signed s;
  int unsigned e;

  res = '0;
  if (x == '0) begin
    res.zero = 1'b1;
    return res;
  end
  e = cs_model_log2(x);
  m = cs_model_mantissa(x, e, 16);
  y0 = 64'(cs_model_seed(int'((m >> 7) & 64'd255)));

  p = m * y0;
  r = longint'(16'((~p) >> 7));
  r = (r >= 32768) ? r - 65536 : r;
  c = longint'(y0) * r;
  s = longint'(y0) + (c >>> 24) + longint'((c >> 23) & 1);

  res.exp = 7'(e);
  res.mant = 24'((s > 65535) ? 65535 : s);
  return res;
endfunction

// Wide variant, 24-bit mantissa, first step on the high 16 bits, second on all 24
function automatic cs_model_recip_t cs_model_recip24(logic [63:0] x);
  cs_model_recip_t res;
  longint unsigned m;
  longint signed h;
  longint signed l;
  longint signed y0;
  longint signed p_h;
  longint signed p_l;
  longint signed r1;
  longint signed c1;
  longint signed a;
  longint signed p_all;
  longint signed y1;
  longint signed s_all;
  longint signed r2;
  longint signed c2;
  longint signed s;
  longint signed mask26;
  int unsigned e;

  res = '0;
  if (x == '0) begin
    res.zero = 1'b1;
    return res;
  end
  mask26 = (64'sd1 <<< 26) - 1;
  e = cs_model_log2(x);
  m = cs_model_mantissa(x, e, 24);
  h = longint'(m >> 8);
  l = longint'(m & 64'd255);
  y0 = longint'(cs_model_seed(int'((m >> 15) & 64'd255)));

  // First step on h, truncated
  p_h = h * y0;
  p_l = l * y0;
  r1 = longint'(16'((~p_h) >>> 7));
  r1 = (r1 >= 32768) ? r1 - 65536 : r1;
  c1 = y0 * r1;
  a = longint'(8'(c1 >>> 24));
  a = (a >= 128) ? a - 256 : a;
  p_all = ((p_h <<< 8) + p_l) & mask26;
  y1 = y0 + a;

  // Second step on the whole mantissa, products modulo 2^26
  s_all = (p_all + ((h * a) <<< 8) + l * a) & mask26;
  r2 = longint'(16'((~s_all) >>> 10));
  r2 = (r2 >= 32768) ? r2 - 65536 : r2;
  c2 = y1 * r2;
  s = (y1 <<< 8) + (c2 >>> 21) + ((c2 >>> 20) & 1);

  res.exp = 7'(e);
  res.mant = 24'((s > 64'sd16777215) ? 64'sd16777215 : s);
  return res;
endfunction
