// ri_gen_wmat: random INT8 or BF16 weight matrices with a chosen sparsity pattern, for the
// BBCSR image encoder. Padding channels (ci >= in_c of each tap) are always zero, and
// depthwise matrices are block diagonal (output channel m only at k = tap*Cp + m). BF16
// values (also used for activations and residuals) are normal numbers of moderate range,
// or with a chosen percentage drawn from the special classes: subnormals, signed zeros,
// infinities, NaNs, huge and tiny magnitudes (products that overflow or underflow) and
// values that cancel (+v and -v). INT4 matrices (int4) have the same presence with values
// -8..-1 and 1..7 at the non-zero positions. FP8 matrices (gen_fp8) have the INT8
// presence with an E4M3 or E5M2 byte at every non-zero position (fp8_val: normal values
// of moderate range, or a chosen percentage of subnormals, signed zeros, the largest
// finite value, E5M2 infinities, NaNs and values that cancel the previous one).
class ri_gen_wmat;
  typedef enum int {
    SP_DENSE,       // every element random (stored dense, pattern 0xFFFF)
    SP_RAND50,      // each element zero with probability 1/2
    SP_BLOCK,       // whole 4x4 tiles present or absent, present tiles 2x2-block patterns
    SP_EMPTY_ROWS,  // some block rows have no tile at all
    SP_RUNS,        // runs of absent tiles along K
    SP_SINGLE,      // one non-zero per present tile
    SP_NUM
  } sparsity_e;

  static function string name(sparsity_e s);
    case (s)
      SP_DENSE:      return "dense";
      SP_RAND50:     return "rand50";
      SP_BLOCK:      return "block";
      SP_EMPTY_ROWS: return "empty_rows";
      SP_RUNS:       return "runs";
      SP_SINGLE:     return "single";
      default:       return "?";
    endcase
  endfunction

  static function sparsity_e from_name(string s);
    for (int i = 0; i < SP_NUM; i++) if (name(sparsity_e'(i)) == s) return sparsity_e'(i);
    ri_log::error({"unknown sparsity pattern ", s});
    return SP_DENSE;
  endfunction

  static function byte nzval();
    byte v;
    do v = byte'($urandom); while (v == 0);
    return v;
  endfunction

  // A non-zero INT4 weight: -8..-1 or 1..7.
  static function byte nzval4();
    byte v;
    do v = byte'($urandom_range(15)) - 8; while (v == 0);
    return v;
  endfunction

  // Special BF16 value classes (coverage bins of ri_coverage).
  typedef enum int {
    BV_NORMAL,
    BV_SUBNORMAL,
    BV_ZERO,
    BV_INF,
    BV_NAN,
    BV_HUGE,
    BV_TINY,
    BV_NUM
  } bval_e;

  static bit [15:0] cancel_last = 16'h3F80;

  // Class of a BF16 bit pattern.
  static function bval_e bclass(bit [15:0] x);
    return bval_e'(ri_fp::bclass(x));
  endfunction

  // A normal BF16 value with exponent -4..4 (products and short sums stay normal).
  static function bit [15:0] bf_normal();
    bit [15:0] v;
    v[15] = $urandom_range(1);
    v[14:7] = 8'(127 + $urandom_range(8) - 4);
    v[6:0] = 7'($urandom);
    return v;
  endfunction

  // A BF16 value: special with probability special_pct percent, else normal. Never +0
  // unless the zero class is drawn (so an element drawn as a weight is stored).
  static function bit [15:0] bf_val(int special_pct = 0);
    bit [15:0] v = bf_normal();
    if ($urandom_range(99) < special_pct) begin
      case ($urandom_range(7))
        0: v = {1'($urandom), 8'h00, 7'($urandom_range(127, 1))};  // subnormal
        1: v = {1'($urandom), 15'h0};  // +0 or -0
        2: v = {1'($urandom), 15'h7F80};  // infinity
        3: v = ($urandom_range(1) != 0) ? 16'h7FC0 :
               {1'($urandom), 8'hFF, 7'($urandom_range(127, 1))};  // NaN
        4: v = {1'($urandom), 8'(250 + $urandom_range(4)), 7'($urandom)};  // huge: overflow
        5: v = {1'($urandom), 8'(1 + $urandom_range(10)), 7'($urandom)};  // tiny: underflow
        6: v = cancel_last ^ 16'h8000;  // the negative of the previous value: cancellation
        default: v = {1'($urandom), 8'(120 + $urandom_range(14)), 7'($urandom)};
      endcase
    end
    cancel_last = v;
    return v;
  endfunction

  // m x (taps*cp) matrix; in_c real channels per tap. bf16 selects BF16 values with
  // special_pct percent special values; int4 selects INT4 values (bf16 is then ignored).
  static function ri_wmat gen(int m, int taps, int cp, int in_c, bit depthwise,
                              sparsity_e sp, bit bf16 = 0, int special_pct = 0,
                              bit int4 = 0);
    ri_wmat w = new(m, taps * cp, bf16, int4);
    int kc = (taps * cp) / 4;
    int br = (m + 3) / 4;
    bit tile_on[];
    int run_left = 0;
    bit run_on = 1;
    tile_on = new[br * kc];
    // tile presence
    for (int b = 0; b < br; b++) begin
      bit row_empty = (sp == SP_EMPTY_ROWS) && ($urandom_range(2) == 0);
      for (int c = 0; c < kc; c++) begin
        bit on = 1;
        case (sp)
          SP_BLOCK: on = $urandom_range(1);
          SP_EMPTY_ROWS: on = !row_empty;
          SP_RUNS: begin
            if (run_left == 0) begin
              run_on = !run_on;
              run_left = $urandom_range(6, 1);
            end
            run_left--;
            on = run_on;
          end
          default: on = 1;
        endcase
        tile_on[b * kc + c] = on;
      end
    end
    for (int r = 0; r < m; r++) begin
      for (int k = 0; k < taps * cp; k++) begin
        int tap = k / cp;
        int ci = k % cp;
        int b = r / 4;
        int c = k / 4;
        byte v = 0;
        if (ci >= in_c) continue;
        if (depthwise && ci != r) continue;
        if (!tile_on[b * kc + c]) continue;
        case (sp)
          SP_DENSE:  v = byte'($urandom);
          SP_RAND50: v = ($urandom_range(1) == 0) ? 8'sd0 : nzval();
          SP_BLOCK: begin
            // 2x2 sub-blocks of the tile on or off by a hash of their position
            int sb = ((r % 4) / 2) * 2 + (k % 4) / 2;
            int h = (b * 131 + c * 71 + sb * 29) % 3;
            v = (h == 0) ? 8'sd0 : nzval();
          end
          SP_SINGLE: v = ((r % 4) == (c % 4) && (k % 4) == ((b + c) % 4)) ? nzval() : 8'sd0;
          default:   v = ($urandom_range(3) == 0) ? 8'sd0 : nzval();
        endcase
        if (depthwise && sp != SP_DENSE && v == 0 && $urandom_range(1)) v = nzval();
        if (int4) begin
          // the same presence (an INT8 draw of zero stays absent), an INT4 value
          w.set(r, k, (v != 0) ? nzval4() : 8'sd0);
          continue;
        end
        w.set(r, k, v);
        // BF16: the same presence, a BF16 value for every non-zero INT8 draw
        if (w.bf16) w.set16(r, k, (v != 0) ? bf_val(special_pct) : 16'h0000);
      end
    end
    return w;
  endfunction

  // A normal FP8 value of the format (0 E4M3, 1 E5M2) with magnitude in [1/8, 8): products
  // and short sums stay far from both ends of the output formats.
  static function bit [7:0] fp8_normal(bit e5m2);
    int mw = e5m2 ? 2 : 3;
    int bias = e5m2 ? 15 : 7;
    int e = bias + $urandom_range(5) - 3;
    return 8'(($urandom_range(1) << 7) | (e << mw) | $urandom_range((1 << mw) - 1));
  endfunction

  static bit [7:0] cancel8_last = 8'h38;

  // An FP8 value of the format: special with probability special_pct percent (subnormal,
  // signed zero, the largest finite magnitude, infinity (E5M2; E4M3 has none and draws
  // its largest value), NaN, a large normal, the negative of the previous value), else
  // fp8_normal().
  static function bit [7:0] fp8_val(bit e5m2, int special_pct = 0);
    bit [7:0] v = fp8_normal(e5m2);
    int mw = e5m2 ? 2 : 3;
    if ($urandom_range(99) < special_pct) begin
      case ($urandom_range(6))
        0: v = 8'(($urandom_range(1) << 7) | $urandom_range((1 << mw) - 1, 1));  // subnormal
        1: v = {1'($urandom), 7'h0};  // +0 or -0
        2: v = {1'($urandom), e5m2 ? 7'h7B : 7'h7E};  // largest finite
        3: v = {1'($urandom), e5m2 ? 7'h7C : 7'h7E};  // infinity (E5M2)
        4: v = e5m2 ? {1'($urandom), 5'h1F, 2'($urandom_range(3, 1))} :
               {1'($urandom), 7'h7F};  // NaN
        5: v = {1'($urandom), 7'((e5m2 ? 27 : 13) << mw) | 7'($urandom_range((1 << mw) - 1))};
        default: v = cancel8_last ^ 8'h80;  // cancels the previous value
      endcase
    end
    cancel8_last = v;
    return v;
  endfunction

  // gen() with FP8 values of format e5m2 at every position gen() draws non-zero (dense: at
  // every real position; the values of padding channels stay 0x00, +0 in both formats).
  static function ri_wmat gen_fp8(int m, int taps, int cp, int in_c, bit depthwise,
                                  sparsity_e sp, bit e5m2, int special_pct = 0);
    ri_wmat w = gen(m, taps, cp, in_c, depthwise, sp);
    for (int r = 0; r < m; r++)
      for (int k = 0; k < taps * cp; k++)
        if (w.get(r, k) != 0 || (sp == SP_DENSE && k % cp < in_c && !(depthwise && k % cp != r)))
          w.set(r, k, byte'(fp8_val(e5m2, special_pct)));
    return w;
  endfunction
endclass
