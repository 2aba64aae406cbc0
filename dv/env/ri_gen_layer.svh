// ri_gen_layer: constrained-random compute layer shapes. Scalars only are randomized (one
// randomize() call per layer); tensors, weights and parameters are filled afterwards with
// $urandom. Fields set to a value >= 0 in the fix_* knobs pin that parameter. The
// operand type, output format, residual and a pinned activation are plain knobs applied
// by make() (they do not take part in the randomization, so INT8 layers of a seed stay
// the same); make_pool() draws pool commands. Band streaming (ext_io): make_band() draws
// band_rows (one row, a short last band, one band covering the layer, or any), the
// buffer sizes (exact or with slack), a dense output pixel pitch and the alignments of
// the external tensors; place_bufs() puts the two buffer pairs in the scratchpad on
// 256-byte boundaries, in a random order and with random gaps, from a free offset on
// (the caller keeps weights, parameters and residual outside that range). INT4 weights:
// wt_int4 makes make() set wt_int4 and draw wt_gsel 0..3 (fix_gsel pins it); the scale
// table's address and pitch are left to the caller (ri_gen_params::gen_scales). FP8: the
// knobs fp8, act_e5m2, wt_e5m2 (FP8 operands, dtype then INT8) and out_fp8, out_e5m2,
// e5m2_inf (FP8 output, out_fmt then 0) are copied by make(); an FP8 pad value is +0 or a
// normal value of the activation format. They are left clear unless an FP8 case is meant.
class ri_gen_layer;
  rand int mode;
  rand int kh;
  rand int kw;
  rand int stride;
  rand int dil;
  rand int pad;
  rand int in_h;
  rand int in_w;
  rand int in_c;
  rand int out_c;
  rand int act;
  rand int pix_extra;   // in_pix_pitch - Cp
  rand int pad_value;
  // knobs
  int fix_mode = -1;
  int fix_k = -1;
  int fix_stride = -1;
  int fix_dil = -1;
  int fix_pad = -1;
  int max_hw = 10;
  int max_c = 80;
  int max_m = 40;
  int max_macs = 400000;
  int dtype = 0;        // DT_INT8 / DT_BF16 operands
  int out_fmt = 0;      // 0 INT8, 1 BF16 output
  bit residual = 0;     // residual_en
  int fix_act = -1;     // pins the activation (3: PWL table)
  bit wt_int4 = 0;      // INT4 weights with per-group scales (W4A8 or W4A16 by dtype)
  int fix_gsel = -1;    // pins wt_gsel (group size 32 << wt_gsel), else drawn 0..3
  bit fp8 = 0;          // FP8 operands (formats chapter, FP8 layers)
  bit act_e5m2 = 0;     // with fp8: activation format
  bit wt_e5m2 = 0;      // with fp8: weight format
  bit out_fp8 = 0;      // FP8 output
  bit out_e5m2 = 0;     // with out_fp8: output format
  bit e5m2_inf = 0;     // with out_fp8 and out_e5m2: overflow to infinity
  // band streaming knobs
  int band_kind = -1;   // BAND_*: pins how band_rows is drawn (-1 any)
  int fix_band_rows = -1;
  int min_bands = 1;    // band_rows lowered until the layer has this many bands
  int slack_pct = 50;   // share of buffers drawn with slack
  // drawn by make_band(): byte offsets of the external tensors from their allocation
  int ext_in_off;
  int ext_out_off;
  bit out_first;        // place_bufs(): output buffers below the input buffers

  typedef enum int {
    BAND_ONE    = 0,    // band_rows = 1
    BAND_SHORT  = 1,    // several bands, the last one shorter
    BAND_SINGLE = 2,    // one band covers the layer (band_rows >= out_h)
    BAND_ANY    = 3,    // 1 .. out_h
    BAND_NUM    = 4
  } band_kind_e;

  constraint c_mode {
    mode inside {[0:2]};
    fix_mode >= 0 -> mode == fix_mode;
  }
  constraint c_kernel {
    kh inside {[1:7]};
    kw inside {[1:7]};
    stride inside {[1:2]};
    dil inside {[1:3]};
    pad inside {[0:3]};
    fix_k >= 0 -> (kh == fix_k && kw == fix_k);
    fix_stride >= 0 -> stride == fix_stride;
    fix_dil >= 0 -> dil == fix_dil;
    fix_pad >= 0 -> pad == fix_pad;
    mode == 0 -> (kh == 1 && kw == 1 && stride == 1 && dil == 1 && pad == 0);
    pad <= (dil * (kh - 1) + 1) / 2 + 1;
    pad <= (dil * (kw - 1) + 1) / 2 + 1;
  }
  constraint c_shape {
    in_h inside {[1:max_hw]};
    in_w inside {[1:max_hw]};
    in_c inside {[1:max_c]};
    out_c inside {[1:max_m]};
    mode == 2 -> out_c == in_c;
    in_h + 2 * pad >= dil * (kh - 1) + 1;
    in_w + 2 * pad >= dil * (kw - 1) + 1;
    pix_extra inside {[0:8]};
    act inside {[0:2]};
    pad_value inside {[-128:127]};
  }

  // Builds the layer (descriptor fields other than addresses) after randomize().
  function ri_layer make();
    ri_layer l = new();
    l.mode = mode;
    l.kh = kh;
    l.kw = kw;
    l.stride = stride;
    l.dil = dil;
    l.pad_top = pad;
    l.pad_left = pad;
    l.in_h = in_h;
    l.in_w = in_w;
    l.in_c = in_c;
    l.out_c = out_c;
    l.out_h = ri_layer::out_dim(in_h, pad, dil, kh, stride);
    l.out_w = ri_layer::out_dim(in_w, pad, dil, kw, stride);
    l.dtype = fp8 ? DT_INT8 : dtype;
    l.out_fmt = out_fp8 ? 0 : out_fmt;
    l.fp8 = fp8;
    l.act_e5m2 = fp8 && act_e5m2;
    l.wt_e5m2 = fp8 && wt_e5m2;
    l.out_fp8 = out_fp8;
    l.out_e5m2 = out_fp8 && out_e5m2;
    l.e5m2_inf = out_fp8 && out_e5m2 && e5m2_inf;
    l.residual_en = residual;
    l.in_pix_pitch = l.cp() * l.ein() + pix_extra * l.ein();
    l.in_row_pitch = l.in_pix_pitch * in_w + (pix_extra % 3) * 4;
    l.out_pix_pitch = out_c * l.eout() + (pix_extra % 4) * l.eout();
    l.out_row_pitch = l.out_pix_pitch * l.out_w + (pix_extra % 2) * 8;
    l.act = (fix_act >= 0) ? fix_act : act;
    l.pad_value = pad_value & 8'hFF;
    // BF16 padding: a normal value of moderate range, or zero
    if (dtype == DT_BF16 && !fp8)
      l.pad_value = ($urandom_range(1) != 0) ? 0 : ri_gen_wmat::bf_normal();
    if (fp8) l.pad_value = ($urandom_range(1) != 0) ? 0 : ri_gen_wmat::fp8_normal(l.act_e5m2);
    if (wt_int4) begin
      l.wt_int4 = 1;
      l.wt_gsel = (fix_gsel >= 0) ? fix_gsel : $urandom_range(3);
    end
    return l;
  endfunction

  function bit draw(output ri_layer l);
    for (int tries = 0; tries < 20; tries++) begin
      if (!this.randomize()) begin
        ri_log::error("ri_gen_layer: randomize() failed");
        return 0;
      end
      l = make();
      if (longint'(l.pixels()) * l.out_c * l.kdim() <= max_macs) return 1;
    end
    return 1;
  endfunction

  static function string band_name(int k);
    case (k)
      BAND_ONE: return "one";
      BAND_SHORT: return "short";
      BAND_SINGLE: return "single";
      BAND_ANY: return "any";
      default: return "mix";
    endcase
  endfunction

  static function int band_from_name(string s);
    for (int k = 0; k < BAND_NUM; k++) if (s == band_name(k)) return k;
    return -1;
  endfunction

  // Turns a resident layer from make() into a band-streaming one: band_rows, buffer sizes
  // in 256-byte units, dense output pixels (out_pix_pitch = out_c elements), a random gap
  // between output rows, and external alignments 0..255. Addresses are left to the
  // caller (place_bufs() and the external allocation).
  function void make_band(ri_layer l);
    int k = (band_kind >= 0) ? band_kind : $urandom_range(BAND_NUM - 1);
    int r;
    int in_rows;
    int out_rows;
    l.ext_io = 1;
    l.out_pix_pitch = l.out_c * l.eout();
    // a gap of whole elements between output rows (BF16 elements stay two-byte aligned)
    l.out_row_pitch = l.out_w * l.out_pix_pitch +
                      (($urandom_range(2) == 0) ? 0 : l.eout() * $urandom_range(20, 1));
    case (k)
      BAND_ONE: r = 1;
      BAND_SHORT: begin
        // out_h = q*r + t with 0 < t < r, q >= 1
        r = 1;
        for (int t = 0; t < 20; t++) begin
          int c = $urandom_range((l.out_h > 2) ? l.out_h - 1 : 2, 2);
          if (c < l.out_h && l.out_h % c != 0) begin
            r = c;
            break;
          end
        end
      end
      BAND_SINGLE: r = l.out_h + $urandom_range(2);
      default: r = $urandom_range(l.out_h, 1);
    endcase
    if (fix_band_rows > 0) r = fix_band_rows;
    l.band_rows = r;
    while (l.band_rows > 1 && l.n_bands() < min_bands) l.band_rows--;
    in_rows = (l.in_span() < l.in_h) ? l.in_span() : l.in_h;
    out_rows = (l.band_rows < l.out_h) ? l.band_rows : l.out_h;
    l.in_buf_size = (in_rows * l.in_row_pitch + 255) / 256;
    l.out_buf_size = (out_rows * l.out_row_pitch + 255) / 256;
    if ($urandom_range(99) < slack_pct) l.in_buf_size += $urandom_range(2, 1);
    if ($urandom_range(99) < slack_pct) l.out_buf_size += $urandom_range(2, 1);
    ext_in_off = $urandom_range(255);
    ext_out_off = $urandom_range(255);
    // BF16 tensors are element-aligned (the descriptor check rejects an odd ext_in or
    // ext_out, codes 0x64 and 0x69)
    if (l.dtype == DT_BF16) ext_in_off &= ~1;
    if (l.out_fmt) ext_out_off &= ~1;
    out_first = $urandom_range(1);
  endfunction

  // Places the input and output buffer pairs from scratchpad offset *next on (rounded up
  // to 256 bytes, an optional 256-byte gap before each pair) and advances *next past them.
  function void place_bufs(ri_layer l, ref int next);
    for (int i = 0; i < 2; i++) begin
      bit is_out = (i == 0) == out_first;
      int units = is_out ? l.out_buf_size : l.in_buf_size;
      int a = (next + 255) / 256 + $urandom_range(1);
      if (is_out) l.out_buf = a;
      else l.in_buf = a;
      next = 256 * (a + 2 * units);
    end
  endfunction

  // A pool command: kind POOL_MAX / POOL_AVG / POOL_GAVG, kernel k x k, stride, padding;
  // sizes random within the knobs. Max pooling keeps pad < k, so no window lies in the
  // padding only (its maximum is not defined).
  function ri_layer make_pool(int kind, int k, int s, int pad, int dt, int c = -1);
    ri_layer l = new();
    l.opcode = OP_POOL;
    l.mode = kind;
    l.dtype = dt;
    l.out_fmt = dt;
    l.in_c = (c > 0) ? c : $urandom_range(max_c, 1);
    l.out_c = l.in_c;
    if (kind == POOL_GAVG) begin
      l.in_h = $urandom_range(max_hw, 1);
      l.in_w = $urandom_range(max_hw, 1);
      l.out_h = 1;
      l.out_w = 1;
    end else begin
      l.kh = k;
      l.kw = k;
      l.stride = s;
      l.pad_top = pad;
      l.pad_left = pad;
      l.in_h = $urandom_range(max_hw, (k > 2 * pad) ? k - 2 * pad : 1);
      l.in_w = $urandom_range(max_hw, (k > 2 * pad) ? k - 2 * pad : 1);
      l.out_h = ri_layer::out_dim(l.in_h, pad, 1, k, s);
      l.out_w = ri_layer::out_dim(l.in_w, pad, 1, k, s);
    end
    l.in_pix_pitch = l.in_c * l.ein() + $urandom_range(3) * l.ein();
    l.in_row_pitch = l.in_pix_pitch * l.in_w + $urandom_range(2) * 4;
    l.out_pix_pitch = l.out_c * l.eout() + $urandom_range(2) * l.eout();
    l.out_row_pitch = l.out_pix_pitch * l.out_w + $urandom_range(1) * 8;
    l.act = (fix_act >= 0) ? fix_act : $urandom_range(2);
    l.pad_value = (dt == DT_BF16) ? ri_gen_wmat::bf_normal() : $urandom_range(255);
    return l;
  endfunction
endclass
