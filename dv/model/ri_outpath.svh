// ri_outpath: the output path of the numerics chapter (Output path, PWL table): INT8
// requantization, the BF16-operand INT8 conversion, residual add, output zero point and
// saturation, the BF16 output path and the activations (ReLU, clipped ReLU, PWL table)
// for both output formats, and the FP8 output (numerics chapter, FP8 output: conversion
// with f2f8, residual of the output format, activations on the FP8 value). Pure functions
// of their arguments; the reference model calls them once per output element. seg
// returns the table segment used (-1: no look-up).
class ri_outpath;
  // INT8 operands, steps 1-3: q = round(((acc + bias) * mult) >> shift).
  static function longint requant_q(int acc, int bias, int mult, int shift);
    int a = acc + bias;
    logic signed [71:0] t;
    logic signed [71:0] rr;
    t = 72'(signed'(a)) * 72'(signed'(mult));
    if (shift == 0) rr = t;
    else rr = (t + (72'sd1 <<< (shift - 1))) >>> shift;
    // |t| <= 2^62, so q fits 64 bits
    return longint'(rr);
  endfunction

  // BF16 operands, INT8 output, steps 1-2: q = f2i(fmul(fadd(acc, bias), scale)).
  static function longint bf16_q(bit [31:0] acc, bit [31:0] bias, bit [31:0] scale);
    return longint'(ri_fp::f2i(ri_fp::fmul(ri_fp::fadd(acc, bias), scale)));
  endfunction

  // Step 4: residual term v of one INT8 residual element.
  static function longint residual_v(byte res, byte res_zp, int res_mult, int res_shift);
    longint u = (longint'(res) - longint'(res_zp)) * longint'(shortint'(res_mult));
    if (res_shift == 0) return u;
    return (u + (longint'(1) <<< (res_shift - 1))) >>> res_shift;
  endfunction

  static function int pwl_seg_int8(const ref ri_pwl_s t, input byte y);
    int i = 0;
    for (int j = 1; j < 64; j++) if (shortint'(t.bp[j]) <= shortint'(y)) i++;
    return i;
  endfunction

  static function byte pwl_int8(const ref ri_pwl_s t, input byte y, output int seg);
    longint z;
    seg = pwl_seg_int8(t, y);
    z = ((longint'(shortint'(t.slope[seg])) * longint'(y) + 128) >>> 8) +
        longint'(shortint'(t.off[seg]));
    if (z > 127) z = 127;
    if (z < -128) z = -128;
    return byte'(z);
  endfunction

  // Steps 5-6 of the INT8 output: zero point, saturation and activation.
  static function byte int8_tail(longint q, longint v, byte zp, byte clo, byte chi, int act,
                                 const ref ri_pwl_s t, output int seg);
    longint y = q + v + longint'(zp);
    byte yo;
    seg = -1;
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    yo = byte'(y);
    case (act)
      ACT_RELU: if (yo < zp) yo = zp;
      ACT_CLIP: begin
        if (yo < clo) yo = clo;
        if (yo > chi) yo = chi;
      end
      ACT_PWL: yo = pwl_int8(t, yo, seg);
      default: ;
    endcase
    return yo;
  endfunction

  static function int pwl_seg_bf16(const ref ri_pwl_s t, input bit [15:0] y);
    int i = 0;
    // a subnormal breakpoint reads as zero of its sign (numerics chapter, PWL table)
    for (int j = 1; j < 64; j++) if (ri_fp::bf_le(ri_fp::bf_flush(t.bp[j]), y)) i++;
    return i;
  endfunction

  static function bit [15:0] pwl_bf16(const ref ri_pwl_s t, input bit [15:0] y,
                                      output int seg);
    seg = -1;
    if (ri_fp::bf_is_nan(y)) return y;
    seg = pwl_seg_bf16(t, y);
    return ri_fp::f2bf(ri_fp::fadd(ri_fp::bmul(t.slope[seg], y), ri_fp::bf2f(t.off[seg])));
  endfunction

  // Step 5 of the BF16 output: activation on the BF16 value.
  static function bit [15:0] bf16_act(bit [15:0] y, int act, bit [15:0] lo, bit [15:0] hi,
                                      const ref ri_pwl_s t, output int seg);
    bit [15:0] v = y;
    seg = -1;
    case (act)
      ACT_RELU: if (y[15] && !ri_fp::bf_is_nan(y)) v = 16'h0000;
      ACT_CLIP: begin
        // a subnormal bound reads as zero of its sign (numerics chapter, BF16 output)
        bit [15:0] lo_f = ri_fp::bf_flush(lo);
        bit [15:0] hi_f = ri_fp::bf_flush(hi);
        if (ri_fp::bf_lt(v, lo_f)) v = lo_f;
        if (ri_fp::bf_lt(hi_f, v)) v = hi_f;
      end
      ACT_PWL: v = pwl_bf16(t, y, seg);
      default: ;
    endcase
    return v;
  endfunction

  // BF16 output steps 2-4: y = f2bf(fmul(f, scale) [+ bf2f(res)]).
  static function bit [15:0] bf16_y(bit [31:0] f, bit [31:0] scale, bit res_en,
                                    bit [15:0] res);
    bit [31:0] g = ri_fp::fmul(f, scale);
    if (res_en) g = ri_fp::fadd(g, ri_fp::bf2f(res));
    return ri_fp::f2bf(g);
  endfunction

  // FP8 output steps 2-4: y = f2f8(fmul(f, scale) [+ f8f(res)]) in the output format
  // (e5m2) with its overflow rule (inf); the residual element is a value of that format.
  static function bit [7:0] fp8_y(bit [31:0] f, bit [31:0] scale, bit res_en, bit [7:0] res,
                                  bit e5m2, bit inf);
    bit [31:0] g = ri_fp::fmul(f, scale);
    if (res_en) g = ri_fp::fadd(g, ri_fp8::f8f(res, e5m2));
    return ri_fp8::f2f8(g, e5m2, inf);
  endfunction

  // FP8 output step 5: activation on the FP8 value y. ReLU: 0x00 for a non-NaN value with
  // the sign bit set. Clipped ReLU: f8bf(y) against the BF16 bounds by value (a subnormal
  // bound reads as zero of its sign); a selected bound is written as f2f8(bf2f(bound)),
  // otherwise y keeps its encoding; NaN passes. PWL: the segment of f8bf(y) as for BF16,
  // z = f2f8(fadd(bmul(slope, f8bf(y)), bf2f(offset))); a NaN y gives the format's NaN.
  static function bit [7:0] fp8_act(bit [7:0] y, int act, bit [15:0] lo, bit [15:0] hi,
                                    const ref ri_pwl_s t, input bit e5m2, input bit inf,
                                    output int seg);
    bit [15:0] v = ri_fp8::f8bf(y, e5m2);
    bit [7:0] o = y;
    seg = -1;
    case (act)
      ACT_RELU: if (y[7] && !ri_fp8::is_nan(y, e5m2)) o = 8'h00;
      ACT_CLIP: begin
        bit [15:0] lo_f = ri_fp::bf_flush(lo);
        bit [15:0] hi_f = ri_fp::bf_flush(hi);
        if (ri_fp::bf_lt(v, lo_f)) begin
          v = lo_f;
          o = ri_fp8::f2f8(ri_fp::bf2f(lo), e5m2, inf);
        end
        if (ri_fp::bf_lt(hi_f, v)) o = ri_fp8::f2f8(ri_fp::bf2f(hi), e5m2, inf);
      end
      ACT_PWL: begin
        if (ri_fp8::is_nan(y, e5m2)) return e5m2 ? ri_fp8::E5_QNAN : ri_fp8::E4_QNAN;
        seg = pwl_seg_bf16(t, v);
        o = ri_fp8::f2f8(ri_fp::fadd(ri_fp::bmul(t.slope[seg], v), ri_fp::bf2f(t.off[seg])),
                         e5m2, inf);
      end
      default: ;
    endcase
    return o;
  endfunction
endclass
