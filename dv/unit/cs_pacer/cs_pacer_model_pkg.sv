// Serial model of the pacer's arithmetic, written from the pacer and reciprocal chapters.
package cs_pacer_model_pkg;
  import cs_pkg::*;

  typedef logic [127:0] wide_t;

  localparam logic [T_W-1:0] TIME_MAX = '1;

  // Narrow reciprocal, step by step as the reciprocal chapter defines it
  function automatic void recip16(input logic [RATE_W-1:0] x, output longint mant,
                                  output int exponent, output bit zero);
    longint m;
    longint seed;
    longint product;
    longint residue;
    longint correction;
    longint sum;
    int index;

    zero = (x == '0);
    mant = 0;
    exponent = 0;
    if (zero) return;
    for (int b = 0; b < RATE_W; b++) if (x[b]) exponent = b;
    if (exponent >= 15) m = longint'(64'(x) >> (exponent - 15));
    else m = longint'(x) << (15 - exponent);
    index = int'((m >> 7) & 255);
    seed = ((longint'(1) << 33) / ((longint'(1) << 16) + 256 * index + 127) + 1) >> 1;
    product = m * seed;
    residue = ((~product) >> 7) & 64'hffff;
    if (residue >= 32768) residue -= 65536;
    correction = seed * residue;
    sum = seed + (correction >>> 24) + ((correction >> 23) & 1);
    mant = (sum > 65535) ? 65535 : sum;
  endfunction

  // Rate in bytes per ns, LSB 2^-52
  function automatic wide_t rate_ns(logic [RATE_W-1:0] r);
    return (wide_t'(r) * wide_t'(INV_NS)) >> 24;
  endfunction

  // Bytes of service in dt ns at rate r, 56.8
  function automatic logic [VT_W-1:0] service(logic [RATE_W-1:0] r, logic [T_W-1:0] dt);
    wide_t clipped;
    clipped = (dt[T_W-1:40] != '0) ? wide_t'(40'hff_ffff_ffff) : wide_t'(dt);
    return VT_W'((rate_ns(r) * clipped) >> 44);
  endfunction

  // Wait in ns for a lead in 56.8 bytes at rate r, and whether it saturates
  function automatic void wait_ns(input logic [VT_W-1:0] lead, input logic [RATE_W-1:0] r,
                                  output logic [T_W-1:0] value, output bit saturated);
    longint mant;
    int rate_exp;
    bit rate_zero;
    int lead_exp;
    longint lead_mant;
    longint fold;
    int fold_top;
    longint factor;
    wide_t product;
    int shift;
    wide_t scaled;

    value = '0;
    saturated = 0;
    if (lead == '0) return;
    recip16(r, mant, rate_exp, rate_zero);
    if (rate_zero) begin
      saturated = 1;
      return;
    end
    lead_exp = 0;
    for (int b = 0; b < VT_W; b++) if (lead[b]) lead_exp = b;
    if (lead_exp >= 15) lead_mant = longint'(lead >> (lead_exp - 15));
    else lead_mant = longint'(lead) << (15 - lead_exp);
    fold = mant * 61035;
    fold_top = (fold >= (longint'(1) << 31)) ? 1 : 0;
    factor = fold >> (14 + fold_top);
    product = wide_t'(lead_mant) * wide_t'(factor);
    shift = lead_exp + fold_top - rate_exp + 5;
    if (shift >= 0) begin
      if (shift > 64) begin
        saturated = 1;
        return;
      end
      scaled = product << shift;
    end else begin
      scaled = (product + (wide_t'(1) << (-shift - 1))) >> (-shift);
    end
    if (scaled[127:64] != '0) saturated = 1;
    else value = scaled[63:0];
  endfunction

  function automatic logic [T_W-1:0] add_saturating(logic [T_W-1:0] a, logic [T_W-1:0] b);
    logic [T_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[T_W] ? TIME_MAX : sum[T_W-1:0];
  endfunction

  // F ahead of V: F - V on the extended values lies in [0, 2^63)
  function automatic bit is_ahead(logic [VT_EXT_W-1:0] finish, logic [VT_EXT_W-1:0] vt);
    return finish >= vt && finish - vt < (VT_EXT_W'(1) << 63);
  endfunction

endpackage
