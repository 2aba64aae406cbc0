// ri_fp: the binary32 and BF16 operations of the numerics chapter (Binary32 operations) on
// bit patterns, with integer arithmetic only: fadd, fmul, bmul, i2f, f2bf, f2i, bf2f and
// the BF16 value comparisons of the output path. Every operation rounds to nearest even;
// a subnormal input is read as zero of its sign and a result whose magnitude after
// rounding to 24 significant bits (exponent unbounded) is below 2^-126 becomes zero of its
// sign; a NaN result is the canonical quiet NaN 0x7FC00000 (0x7FC0 in BF16).
class ri_fp;
  localparam bit [31:0] QNAN = 32'h7FC0_0000;
  localparam bit [15:0] BQNAN = 16'h7FC0;
  localparam bit [31:0] PINF = 32'h7F80_0000;

  static function bit is_nan(bit [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] != 0;
  endfunction
  static function bit is_inf(bit [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] == 0;
  endfunction
  // zero after flushing (true zero or subnormal)
  static function bit is_zero(bit [31:0] a);
    return a[30:23] == 8'h00;
  endfunction
  static function bit bf_is_nan(bit [15:0] x);
    return x[14:7] == 8'hFF && x[6:0] != 0;
  endfunction

  // Rounds s * m * 2^e (m > 0) to binary32 with RNE, then applies overflow and flush.
  // The bits of m below the rounding position must carry a sticky bit when the exact
  // value had more bits (callers keep at least two spare bits below the sticky).
  static function bit [31:0] round_pack(bit s, int e, longint unsigned m);
    int p = 63;
    longint unsigned sig;
    int be;
    while (p > 0 && m[p] == 1'b0) p--;
    if (p > 23) begin
      int sh = p - 23;
      longint unsigned rem = m & ((64'd1 << sh) - 1);
      longint unsigned half = 64'd1 << (sh - 1);
      sig = m >> sh;
      if (rem > half || (rem == half && sig[0])) sig++;
    end else begin
      sig = m << (23 - p);
    end
    be = p + e + 127;
    if (sig == (64'd1 << 24)) begin
      sig >>= 1;
      be++;
    end
    if (be >= 255) return {s, 31'h7F80_0000};
    if (be <= 0) return {s, 31'h0};
    return {s, 8'(be), sig[22:0]};
  endfunction

  static function bit [31:0] fadd(bit [31:0] a, bit [31:0] b);
    bit sa = a[31];
    bit sb = b[31];
    int ea = a[30:23];
    int eb = b[30:23];
    longint unsigned ma;
    longint unsigned mb;
    longint unsigned big;
    longint unsigned sml;
    longint unsigned sum;
    int eh;
    int d;
    bit sr;
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return (sa == sb) ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    if (ea == 0 && eb == 0) return {sa & sb, 31'h0};
    if (ea == 0) return b;
    if (eb == 0) return a;
    ma = {40'h0, 1'b1, a[22:0]};
    mb = {40'h0, 1'b1, b[22:0]};
    // order by magnitude: big has the larger exponent (and significand on a tie)
    if (ea > eb || (ea == eb && ma >= mb)) begin
      big = ma << 32;
      sml = mb << 32;
      d = ea - eb;
      eh = ea;
      sr = sa;
    end else begin
      big = mb << 32;
      sml = ma << 32;
      d = eb - ea;
      eh = eb;
      sr = sb;
    end
    if (d >= 60) sml = 64'd1;  // only a sticky bit remains
    else if (d > 0) begin
      bit st = (sml & ((64'd1 << d) - 1)) != 0;
      sml = (sml >> d) | 64'(st);
    end
    if (sa == sb) sum = big + sml;
    else sum = big - sml;
    if (sum == 0) return 32'h0;  // exact cancellation: +0
    return round_pack(sr, eh - 127 - 23 - 32, sum);
  endfunction

  static function bit [31:0] fmul(bit [31:0] a, bit [31:0] b);
    bit s = a[31] ^ b[31];
    longint unsigned m;
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return QNAN;
    if (is_inf(a) || is_inf(b)) return {s, 31'h7F80_0000};
    if (is_zero(a) || is_zero(b)) return {s, 31'h0};
    m = longint'({1'b1, a[22:0]}) * longint'({1'b1, b[22:0]});
    return round_pack(s, int'(a[30:23]) + int'(b[30:23]) - 2 * 127 - 46, m);
  endfunction

  static function bit [31:0] bf2f(bit [15:0] x);
    if (x[14:7] == 0) return {x[15], 31'h0};
    return {x, 16'h0};
  endfunction

  // BF16 x BF16 product as binary32: exact significands, range limits of fmul.
  static function bit [31:0] bmul(bit [15:0] w, bit [15:0] x);
    return fmul(bf2f(w), bf2f(x));
  endfunction

  static function bit [31:0] i2f(int a);
    longint unsigned m;
    if (a == 0) return 32'h0;
    m = (a < 0) ? longint'(-longint'(a)) : longint'(a);
    return round_pack(a < 0, 0, m);
  endfunction

  static function bit [15:0] f2bf(bit [31:0] a);
    bit [15:0] u = a[31:16];
    if (is_nan(a)) return BQNAN;
    if (a[30:23] == 0) return {a[31], 15'h0};
    if (a[15] && (a[14:0] != 0 || u[0])) u = u + 1;  // may round up to infinity
    return u;
  endfunction

  static function int f2i(bit [31:0] a);
    int e = a[30:23];
    longint unsigned m = {1'b1, a[22:0]};
    longint unsigned q;
    if (is_nan(a)) return 0;
    if (e == 0) return 0;
    if (e >= 158) return a[31] ? 32'h8000_0000 : 32'h7FFF_FFFF;  // |a| >= 2^31
    if (e >= 150) q = m << (e - 150);
    else begin
      int sh = 150 - e;
      if (sh > 40) q = 0;
      else begin
        longint unsigned rem = m & ((64'd1 << sh) - 1);
        longint unsigned half = 64'd1 << (sh - 1);
        q = m >> sh;
        if (rem > half || (rem == half && q[0])) q++;
      end
    end
    // q <= 2^31 - 128 here
    return a[31] ? -int'(q) : int'(q);
  endfunction

  // BF16 value of a small integer (|n| < 256, exact): an INT4 weight entering the array
  // with BF16 activations (numerics chapter, INT4 weights). Zero gives +0.
  static function bit [15:0] bf_of_int(int n);
    int a = (n < 0) ? -n : n;
    int p = 0;
    if (n == 0) return 16'h0000;
    for (int i = 0; i < 8; i++) if (a >= (1 << i)) p = i;
    // a < 2^8: the 8-bit significand holds it exactly
    return {n < 0, 8'(127 + p), 7'((a << (7 - p)) & 8'h7F)};
  endfunction

  // smul of the numerics chapter (INT4 weights): the exact product of a group partial and
  // a BF16 scale s (a subnormal s flushed to zero of its sign), rounded once to binary32
  // with RNE and the flush rule; NaN in or 0 * inf gives the canonical NaN, inf times a
  // non-zero value gives infinity of the product's sign, a magnitude at least 2^128 after
  // rounding gives infinity. smul_i takes an INT32 partial (W4A8; 0 is +0), smul_f a
  // binary32 one (W4A16; a subnormal partial is read as zero, as every operation does).
  static function bit [31:0] smul_i(int p, bit [15:0] s);
    bit sg = (p < 0) ^ s[15];
    longint unsigned mp;
    if (bf_is_nan(s)) return QNAN;
    if (s[14:7] == 8'hFF) return (p == 0) ? QNAN : {sg, 31'h7F80_0000};
    if (s[14:7] == 0 || p == 0) return {sg, 31'h0};
    mp = (p < 0) ? longint'(-longint'(p)) : longint'(p);
    // |p| <= 2^31 times an 8-bit significand: at most 39 bits, exact
    return round_pack(sg, int'(s[14:7]) - 127 - 7, mp * longint'({1'b1, s[6:0]}));
  endfunction

  static function bit [31:0] smul_f(bit [31:0] p, bit [15:0] s);
    // bf2f widens exactly (flushing a subnormal), fmul rounds the exact 24 x 8-bit
    // significand product once
    return fmul(p, bf2f(s));
  endfunction

  // Class of a BF16 value (coverage): 0 normal, 1 subnormal, 2 zero, 3 infinity, 4 NaN,
  // 5 huge (exponent >= 2^63), 6 tiny (exponent <= 2^-63).
  static function int bclass(bit [15:0] x);
    if (x[14:7] == 8'hFF) return (x[6:0] != 0) ? 4 : 3;
    if (x[14:7] == 0) return (x[6:0] != 0) ? 1 : 2;
    if (x[14:7] >= 8'd190) return 5;
    if (x[14:7] <= 8'd64) return 6;
    return 0;
  endfunction

  // A BF16 operand as the numerics chapter reads it: a subnormal is zero of its sign.
  static function bit [15:0] bf_flush(bit [15:0] x);
    return (x[14:7] == 0) ? {x[15], 15'h0} : x;
  endfunction

  // BF16 ordering by value (-0 = +0); false when either is NaN. Subnormal values order
  // by their value here: callers flush the operands the chapter flushes (bf_flush).
  static function int bf_key(bit [15:0] x);
    int mag = x[14:0];
    return x[15] ? -mag : mag;
  endfunction
  static function bit bf_lt(bit [15:0] a, bit [15:0] b);
    if (bf_is_nan(a) || bf_is_nan(b)) return 0;
    return bf_key(a) < bf_key(b);
  endfunction
  static function bit bf_le(bit [15:0] a, bit [15:0] b);
    if (bf_is_nan(a) || bf_is_nan(b)) return 0;
    return bf_key(a) <= bf_key(b);
  endfunction

  // Binary32 value of a real (RNE, flush and overflow as above), for generators; through
  // the binary64 bit pattern, without shortreal.
  static function bit [31:0] from_real(real r);
    bit [63:0] d = $realtobits(r);
    int e = d[62:52];
    if (e == 2047) return (d[51:0] != 0) ? QNAN : {d[63], 31'h7F80_0000};
    if (e == 0) return {d[63], 31'h0};
    return round_pack(d[63], e - 1075, {11'h0, 1'b1, d[51:0]});
  endfunction
  static function real to_real(bit [31:0] a);
    bit [63:0] d;
    if (is_nan(a)) return $bitstoreal(64'h7FF8_0000_0000_0000);
    if (is_inf(a)) return $bitstoreal({a[31], 63'h7FF0_0000_0000_0000});
    if (a[30:23] == 0) return $bitstoreal({a[31], 63'h0});
    d = {a[31], 11'(int'(a[30:23]) - 127 + 1023), a[22:0], 29'h0};
    return $bitstoreal(d);
  endfunction
  static function bit [15:0] bf_from_real(real r);
    return f2bf(from_real(r));
  endfunction
endclass
