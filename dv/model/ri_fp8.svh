// ri_fp8: the FP8 operations of the numerics chapter (FP8) on bit patterns, with integer
// arithmetic only: f8bf (an E4M3 or E5M2 byte to the exact BF16 value), f8f (to binary32),
// fmul8 (the exact binary32 product of two FP8 values of either format, through ri_fp's
// bmul) and f2f8 (binary32 to FP8 with round to nearest even, E4M3 saturating, E5M2
// saturating or overflowing to infinity by the layer's e5m2_inf, NaN to the format's NaN).
// A format argument is 0 for E4M3 and 1 for E5M2 (the descriptor's act_e5m2, wt_e5m2 and
// out_e5m2). Needs ri_fp (included before this file).
class ri_fp8;
  localparam bit [7:0] E4_QNAN = 8'h7F;
  localparam bit [7:0] E5_QNAN = 8'h7E;
  localparam bit [7:0] E4_MAX = 8'h7E;  // 448
  localparam bit [7:0] E5_MAX = 8'h7B;  // 57344
  localparam bit [7:0] E5_INF = 8'h7C;

  // fraction bits and exponent bias of a format
  static function int mbits(bit e5m2);
    return e5m2 ? 2 : 3;
  endfunction
  static function int bias(bit e5m2);
    return e5m2 ? 15 : 7;
  endfunction

  static function bit is_nan(bit [7:0] v, bit e5m2);
    if (e5m2) return v[6:2] == 5'h1F && v[1:0] != 0;
    return v[6:0] == 7'h7F;
  endfunction

  // Value class of a byte (coverage and generators): FC_ZERO, FC_SUB (subnormal), FC_NORM
  // (normal below the largest finite), FC_MAX (the largest finite magnitude), FC_INF
  // (E5M2 only), FC_NAN.
  localparam int FC_ZERO = 0;
  localparam int FC_SUB = 1;
  localparam int FC_NORM = 2;
  localparam int FC_MAX = 3;
  localparam int FC_INF = 4;
  localparam int FC_NAN = 5;
  localparam int FC_NUM = 6;
  static function int fclass(bit [7:0] v, bit e5m2);
    int e = int'(v[6:0]) >> mbits(e5m2);
    if (is_nan(v, e5m2)) return FC_NAN;
    if (e5m2 && v[6:0] == E5_INF[6:0]) return FC_INF;
    if (v[6:0] == (e5m2 ? E5_MAX[6:0] : E4_MAX[6:0])) return FC_MAX;
    if (v[6:0] == 0) return FC_ZERO;
    if (e == 0) return FC_SUB;
    return FC_NORM;
  endfunction

  // BF16 encoding of the value of v (exact; every FP8 NaN gives 0x7FC0).
  static function bit [15:0] f8bf(bit [7:0] v, bit e5m2);
    int mw = mbits(e5m2);
    int e = int'(v[6:0]) >> mw;
    int m = int'(v[6:0]) & ((1 << mw) - 1);
    int x;  // unbiased exponent of the leading one
    int f;  // significand as an integer with mw fraction bits, leading one at bit mw
    if (is_nan(v, e5m2)) return ri_fp::BQNAN;
    if (e5m2 && e == 31) return {v[7], 8'hFF, 7'h0};
    if (e == 0 && m == 0) return {v[7], 15'h0};
    if (e == 0) begin
      // subnormal m * 2^(1 - bias - mw): move the leading one up to bit mw
      x = 1 - bias(e5m2);
      f = m;
      while (f < (1 << mw)) begin
        f = f << 1;
        x = x - 1;
      end
    end else begin
      x = e - bias(e5m2);
      f = (1 << mw) + m;
    end
    return {v[7], 8'(x + 127), 7'((f - (1 << mw)) << (7 - mw))};
  endfunction

  static function bit [31:0] f8f(bit [7:0] v, bit e5m2);
    return ri_fp::bf2f(f8bf(v, e5m2));
  endfunction

  static function bit [31:0] fmul8(bit [7:0] w, bit w_e5m2, bit [7:0] x, bit x_e5m2);
    return ri_fp::bmul(f8bf(w, w_e5m2), f8bf(x, x_e5m2));
  endfunction

  // binary32 to FP8. The magnitude is sig * 2^(e - 23) (sig the 24-bit significand); the
  // grid step of the result is 2^q with q = max(e, emin) - mw; n = sig * 2^(e - 23 - q)
  // rounded to an integer with RNE is the result in grid steps, so n < 2^mw is a
  // subnormal (or zero) and otherwise n = 2^mw + fraction with exponent q + mw, except
  // that n = 2^(mw+1) moves to the next binade.
  static function bit [7:0] f2f8(bit [31:0] a, bit e5m2, bit e5m2_inf);
    int mw = mbits(e5m2);
    int emin = 1 - bias(e5m2);
    bit s = a[31];
    bit [7:0] ovf = {s, (e5m2 && e5m2_inf) ? E5_INF[6:0] : (e5m2 ? E5_MAX[6:0] : E4_MAX[6:0])};
    int e;
    int q;
    int sh;
    int ex;
    int code;
    longint unsigned sig;
    longint unsigned n;
    longint unsigned rem;
    longint unsigned half;
    if (ri_fp::is_nan(a)) return e5m2 ? E5_QNAN : E4_QNAN;
    if (ri_fp::is_inf(a)) return ovf;
    if (a[30:23] == 0) return {s, 7'h0};
    e = int'(a[30:23]) - 127;
    sig = {40'h0, 1'b1, a[22:0]};
    q = ((e > emin) ? e : emin) - mw;
    sh = 23 - e + q;  // right shift of sig that gives grid steps, at least 23 - mw
    if (sh > 60) return {s, 7'h0};
    n = sig >> sh;
    rem = sig & ((64'd1 << sh) - 1);
    half = 64'd1 << (sh - 1);
    if (rem > half || (rem == half && n[0])) n++;
    if (n == 0) return {s, 7'h0};
    if (n < (64'd1 << mw)) return {s, 7'(n)};  // subnormal
    ex = q + mw;  // exponent of the value n * 2^q when n is in [2^mw, 2^(mw+1))
    if (n == (64'd1 << (mw + 1))) begin
      n = n >> 1;
      ex++;
    end
    if (ex + bias(e5m2) > (e5m2 ? 30 : 15)) return ovf;
    code = ((ex + bias(e5m2)) << mw) | int'(n - (64'd1 << mw));
    if (!e5m2 && code == 8'h7F) return ovf;  // 480 and above: past 448
    return {s, 7'(code)};
  endfunction
endclass
