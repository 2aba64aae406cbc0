// ri_gen_params: per-output-channel parameter records and the activation table (formats
// chapter, per-channel parameters). INT8 operands, INT8 output: multiplier and shift are
// drawn so that typical accumulators land inside the INT8 range with some saturation;
// clip bounds are ordered. BF16 operands or BF16 output: FP32 bias and scale (INT32 bias
// for INT8 operands with a BF16 output) and BF16 clip bounds. Residual fields (multiplier,
// shift, zero point) are random. Tables approximate sigmoid, tanh or GELU, or are random
// (sometimes with breakpoints out of order, which the segment count still defines).
// INT4 weights: gen_scales() fills the scale table (formats chapter, Scale table) with
// BF16 scales of a chosen kind and sets the layer's scale_pitch.
class ri_gen_params;
  typedef enum int {
    SC_NORMAL,   // positive normal scales, 1/8 .. 2
    SC_NEG,      // normal scales of both signs, 1/8 .. 2 in magnitude
    SC_SPECIAL,  // a mix: negative, +-0, subnormal, large, and an occasional inf or NaN
    SC_ZERO,     // every scale +0
    SC_NUM
  } scale_kind_e;

  static function string scale_name(scale_kind_e k);
    case (k)
      SC_NORMAL:  return "normal";
      SC_NEG:     return "neg";
      SC_SPECIAL: return "special";
      SC_ZERO:    return "zero";
      default:    return "?";
    endcase
  endfunction

  static function scale_kind_e scale_from_name(string s);
    for (int i = 0; i < SC_NUM; i++) if (scale_name(scale_kind_e'(i)) == s) return scale_kind_e'(i);
    ri_log::error({"unknown scale kind ", s});
    return SC_NORMAL;
  endfunction

  // One BF16 scale of kind k. Normal scales have exponents -3..0 (1/8 .. 2), so a sum of
  // scaled partials stays near the partials' magnitude.
  static function bit [15:0] scale_val(scale_kind_e k);
    bit [15:0] v = {1'b0, 8'(124 + $urandom_range(3)), 7'($urandom)};
    case (k)
      SC_NEG: v[15] = $urandom_range(1);
      SC_ZERO: v = 16'h0000;
      SC_SPECIAL: begin
        v[15] = $urandom_range(1);
        case ($urandom_range(19))
          0, 1: v = {1'($urandom), 15'h0};  // +0 or -0
          2, 3: v = {1'($urandom), 8'h00, 7'($urandom_range(127, 1))};  // subnormal
          4, 5: v = {1'($urandom), 8'(170 + $urandom_range(60)), 7'($urandom)};  // large
          6: v = {1'($urandom), 8'(1 + $urandom_range(20)), 7'($urandom)};  // tiny
          7: v = ($urandom_range(3) == 0) ? {1'($urandom), 8'hFF, 7'($urandom_range(127, 1))} :
                 {1'($urandom), 15'h7F80};  // occasional NaN, else infinity
          default: ;
        endcase
      end
      default: ;
    endcase
    return v;
  endfunction

  // The scale table of layer l: BR rows of scale_pitch bytes, record (b, g) at
  // b*scale_pitch + 8*g with the scale of channel 4b + r in bytes 2r .. 2r+1, every
  // scale of kind k (channels >= M as well: they are read, and do not matter); slack
  // bytes after each row's 8*NG are random. Sets l.scale_pitch = 8*NG + slack (slack a
  // multiple of 8; a negative slack is taken as 0).
  static function void gen_scales(ri_layer l, scale_kind_e k, int slack,
                                  ref byte unsigned tbl[]);
    int ng = l.ngroups();
    int sl = (slack < 0) ? 0 : slack;
    if (sl % 8 != 0) ri_log::error($sformatf("gen_scales: slack %0d not a multiple of 8", sl));
    l.scale_pitch = 8 * ng + sl;
    tbl = new[l.br() * l.scale_pitch];
    foreach (tbl[i]) tbl[i] = 8'($urandom);
    for (int b = 0; b < l.br(); b++)
      for (int g = 0; g < ng; g++)
        for (int r = 0; r < 4; r++) put16(tbl, b * l.scale_pitch + 8 * g + 2 * r, scale_val(k));
  endfunction

  typedef enum int {
    PWL_SIGMOID,
    PWL_TANH,
    PWL_GELU,
    PWL_RANDOM,
    PWL_NUM
  } pwl_kind_e;

  static function string pwl_name(pwl_kind_e k);
    case (k)
      PWL_SIGMOID: return "sigmoid";
      PWL_TANH:    return "tanh";
      PWL_GELU:    return "gelu";
      default:     return "random";
    endcase
  endfunction

  static function pwl_kind_e pwl_from_name(string s);
    for (int i = 0; i < PWL_NUM; i++) if (pwl_name(pwl_kind_e'(i)) == s) return pwl_kind_e'(i);
    ri_log::error({"unknown activation table ", s});
    return PWL_RANDOM;
  endfunction

  static function void gen(int m, int kdim, output byte unsigned img[]);
    img = new[16 * m];
    for (int c = 0; c < m; c++) begin
      int bias = $urandom_range(4000) - 2000;
      int mult = $urandom_range(32'h3FFF_FFFF, 32'h0100_0000);
      int shift;
      byte zp = byte'($urandom_range(40) - 20);
      byte lo = byte'($urandom_range(60) - 100);
      byte hi = byte'($urandom_range(100, 10));
      // accumulators grow like sqrt(kdim)*128*128: scale them to about +-128
      shift = 31 + $clog2(kdim + 1) / 2 + 6 + $urandom_range(2);
      if ($urandom_range(15) == 0) mult = -mult;
      if ($urandom_range(15) == 0) shift = $urandom_range(20);
      if (shift > 63) shift = 63;
      for (int i = 0; i < 4; i++) begin
        img[16 * c + i] = 8'(bias >> (8 * i));
        img[16 * c + 4 + i] = 8'(mult >> (8 * i));
      end
      img[16 * c + 8] = 8'(shift);
      img[16 * c + 9] = zp;
      img[16 * c + 10] = lo;
      img[16 * c + 11] = hi;
      for (int i = 12; i < 16; i++) img[16 * c + i] = 0;
    end
  endfunction

  static function void put32(ref byte unsigned img[], input int a, input bit [31:0] v);
    for (int i = 0; i < 4; i++) img[a + i] = v[8*i +: 8];
  endfunction

  static function void put16(ref byte unsigned img[], input int a, input bit [15:0] v);
    img[a] = v[7:0];
    img[a + 1] = v[15:8];
  endfunction

  // Random residual fields of INT8-output records (bytes 12..15).
  static function void gen_residual(ref byte unsigned img[], input int m);
    for (int c = 0; c < m; c++) begin
      int rm = $urandom_range(2000) - 1000;
      if ($urandom_range(7) == 0) rm = $urandom_range(65535) - 32768;
      put16(img, 16 * c + 12, 16'(rm));
      img[16 * c + 14] = 8'($urandom_range(12));
      img[16 * c + 15] = 8'($urandom_range(60) - 30);
    end
  endfunction

  // Records for every combination other than INT8 operands with INT8 output. mag is the
  // typical magnitude of an accumulator (the scale brings it to about +-64 for INT8
  // outputs and about 1 for BF16 outputs).
  static function void gen_fp(int m, bit dtype, bit out_fmt, real mag,
                              output byte unsigned img[]);
    img = new[16 * m];
    foreach (img[i]) img[i] = 0;
    for (int c = 0; c < m; c++) begin
      real sc = (out_fmt ? 1.0 : 64.0) / mag * (0.5 + $urandom_range(100) / 100.0);
      // signed draw: $urandom_range is unsigned, so the difference is taken as an int
      int bq = $urandom_range(200);
      if ($urandom_range(7) == 0) sc = -sc;
      if (dtype == DT_INT8) put32(img, 16 * c, 32'($urandom_range(4000) - 2000));
      else put32(img, 16 * c, ri_fp::from_real(mag * (bq - 100) / 400.0));
      put32(img, 16 * c + 4, ri_fp::from_real(sc));
      if (out_fmt == 0) begin
        img[16 * c + 8] = 0;
        img[16 * c + 9] = byte'($urandom_range(40) - 20);
        img[16 * c + 10] = byte'($urandom_range(60) - 100);
        img[16 * c + 11] = byte'($urandom_range(100, 10));
      end else begin
        put16(img, 16 * c + 8, ri_fp::bf_from_real(-($urandom_range(100) / 50.0)));
        put16(img, 16 * c + 10, ri_fp::bf_from_real($urandom_range(100, 1) / 50.0));
      end
    end
  endfunction

  static function real fn(pwl_kind_e k, real x);
    case (k)
      PWL_SIGMOID: return 1.0 / (1.0 + $exp(-x));
      PWL_TANH:    return $tanh(x);
      default:     return 0.5 * x * (1.0 + $tanh(0.7978845608 * (x + 0.044715 * x * x * x)));
    endcase
  endfunction

  // The 64-entry table (512 bytes). INT8 output: the input y is an INT8 code of
  // x = y / 16 (x in -8..8), breakpoints every 4 codes from -124, slope Q8.8 and offset
  // INT16 of the chord of each segment for the output code f(x) * 127 (GELU: f(x) * 16).
  // BF16 output: breakpoints every 0.25 from -7.75, BF16 slope and offset of the chord.
  static function void gen_pwl(pwl_kind_e k, bit out_fmt, output byte unsigned img[]);
    img = new[8 * 64];
    foreach (img[i]) img[i] = 0;
    if (k == PWL_RANDOM) begin
      bit shuffled = ($urandom_range(3) == 0);
      int bps[$];
      for (int j = 0; j < 64; j++) bps.push_back($urandom_range(255) - 128);
      if (!shuffled) bps.sort();
      for (int j = 0; j < 64; j++) begin
        if (out_fmt == 0) begin
          put16(img, 8 * j, 16'(bps[j]));
          put16(img, 8 * j + 2, 16'($urandom_range(1024) - 512));
          put16(img, 8 * j + 4, 16'($urandom_range(300) - 150));
        end else begin
          // signed draws: $urandom_range is unsigned, the differences are taken as ints
          int sl = $urandom_range(400);
          int of = $urandom_range(400);
          put16(img, 8 * j, ri_fp::bf_from_real(bps[j] / 16.0));
          put16(img, 8 * j + 2, ri_fp::bf_from_real((sl - 200) / 100.0));
          put16(img, 8 * j + 4, ri_fp::bf_from_real((of - 200) / 100.0));
        end
      end
      return;
    end
    for (int j = 0; j < 64; j++) begin
      if (out_fmt == 0) begin
        real osc = (k == PWL_GELU) ? 16.0 : 127.0;
        int y0 = (j == 0) ? -128 : -128 + 4 * j;
        int y1 = (j == 0) ? -124 : y0 + 4;
        real z0 = fn(k, y0 / 16.0) * osc;
        real z1 = fn(k, y1 / 16.0) * osc;
        real sl = (z1 - z0) / (y1 - y0);
        int slq = $rtoi(sl * 256.0 + ((sl >= 0) ? 0.5 : -0.5));
        int ofs = $rtoi(z0 - sl * y0 + 0.5 + 1000.0) - 1000;
        put16(img, 8 * j, 16'(y0));
        put16(img, 8 * j + 2, 16'(slq));
        put16(img, 8 * j + 4, 16'(ofs));
      end else begin
        real x0 = (j == 0) ? -8.0 : -8.0 + 0.25 * j;
        real x1 = x0 + 0.25;
        real sl = (fn(k, x1) - fn(k, x0)) / 0.25;
        put16(img, 8 * j, ri_fp::bf_from_real(x0));
        put16(img, 8 * j + 2, ri_fp::bf_from_real(sl));
        put16(img, 8 * j + 4, ri_fp::bf_from_real(fn(k, x0) - sl * x0));
      end
    end
  endfunction
endclass
