// ri_layer: a compute (or pool) command as a transaction, with its 64-byte descriptor
// encoding (formats chapter, descriptors) and the descriptor checks, band-streaming
// (ext_io) fields and checks included, and the band geometry of the dataflow chapter
// (Band streaming): band rows, input rows r0/r1 and the buffer bases; INT4 weights
// (formats chapter, INT4 weights and Scale table): group size, group count, K-slice width
// and the scale table's extent; FP8 layers (formats chapter, FP8 layers): the six fields of
// word 0 [15:10], their reserved-bit rules and the combination checks 0x78..0x7A.
class ri_layer;
  // Band-streaming check codes, in the check order of the formats chapter (reported in
  // err_info[7:0] of a rejected descriptor, with the descriptor word in err_info[15:8]).
  localparam int DCHK_BAND_ROWS = 'h50;
  localparam int DCHK_EXT_OUT_PITCH = 'h51;
  localparam int DCHK_EXT_IN_ROW = 'h52;
  localparam int DCHK_EXT_OUT_ROW = 'h53;
  localparam int DCHK_IN_BUF_RANGE = 'h54;
  localparam int DCHK_OUT_BUF_RANGE = 'h55;
  localparam int DCHK_IN_BUF_SIZE = 'h56;
  localparam int DCHK_OUT_BUF_SIZE = 'h57;
  localparam int DCHK_BUF_OVERLAP = 'h58;
  localparam int DCHK_BUF_WEIGHTS = 'h59;
  localparam int DCHK_BUF_PARAMS = 'h5A;
  localparam int DCHK_BUF_RESIDUAL = 'h5B;
  localparam int DCHK_BUF_SCALES = 'h5C;  // INT4: a buffer region overlaps the scale table
  // INT4 weight check codes (formats chapter, Descriptors), in check order; they come
  // after the BF16 alignment checks and before the band-streaming checks.
  localparam int DCHK_INT4_GSEL = 'h70;    // wt_gsel above 3, word 1
  localparam int DCHK_SCALE_ALIGN = 'h71;  // scale_pitch not a multiple of 8, word 14
  localparam int DCHK_SCALE_PITCH = 'h72;  // scale_pitch below 8*NG, word 14
  localparam int DCHK_SCALE_RANGE = 'h73;  // scale table end above the scratchpad, word 13
  // BF16 element-alignment check codes (command processor chapter), in check order; they
  // come after the shape checks and before the band-streaming checks.
  localparam int DCHK_BF16_IN_BASE = 'h60;
  localparam int DCHK_BF16_IN_PIX = 'h61;
  localparam int DCHK_BF16_IN_ROW = 'h62;
  localparam int DCHK_BF16_WT_BASE = 'h63;
  localparam int DCHK_BF16_EXT_IN = 'h64;
  localparam int DCHK_BF16_OUT_BASE = 'h65;
  localparam int DCHK_BF16_OUT_PIX = 'h66;
  localparam int DCHK_BF16_OUT_ROW = 'h67;
  localparam int DCHK_BF16_RES_BASE = 'h68;
  localparam int DCHK_BF16_EXT_OUT = 'h69;
  // FP8 combination checks (formats chapter, FP8 layers), in check order, word 0; they
  // come right after the reserved-bit and ext_io checks and before every other check.
  localparam int DCHK_FP8_DTYPE = 'h78;    // fp8 with dtype = 1
  localparam int DCHK_FP8_INT4 = 'h79;     // fp8 with wt_int4 = 1
  localparam int DCHK_FP8_OUT_FMT = 'h7A;  // out_fp8 with out_fmt = 1

  // word 0
  int  opcode = OP_COMPUTE;
  bit  irq_en;
  bit  wait_prev = 1;  // word 0 bit 9: set unless a test clears it (formats chapter,
                       // Command overlap: clear it only on a command that reads nothing
                       // an earlier command writes; the model flags a violation)
  int  tag;
  // word 1
  int  mode;
  bit  dtype;
  bit  out_fmt;
  int  act;
  bit  residual_en;
  bit  ext_io;
  int  kh = 1;
  int  kw = 1;
  int  stride = 1;
  int  dil = 1;
  int  pad_top;
  int  pad_left;
  // tensors
  int  in_base;
  int  in_h;
  int  in_w;
  int  in_c;
  int  in_pix_pitch;
  int  in_row_pitch;
  int  out_base;
  int  out_h;
  int  out_w;
  int  out_c;
  int  out_pix_pitch;
  int  out_row_pitch;
  int  wt_base;
  int  wt_tiles;
  int  wt_val_bytes;
  int  param_base;
  int  res_base;
  int  pad_value;
  // INT4 weights (compute): word 1 [2] and [5:3], word 13 [31:20], word 14 [31:20]
  bit  wt_int4;
  int  wt_gsel;        // G = 32 << wt_gsel K elements
  int  scale_base;     // scale table address in 256-byte units
  int  scale_pitch;    // bytes between block rows' scale records
  // FP8 (compute): word 0 [10] .. [15]; a format bit is 0 for E4M3, 1 for E5M2
  bit  fp8;            // FP8 operands (dtype and wt_int4 must be 0)
  bit  act_e5m2;       // with fp8: activation format
  bit  wt_e5m2;        // with fp8: weight format
  bit  out_fp8;        // FP8 output, one byte per element (out_fmt must be 0)
  bit  out_e5m2;       // with out_fp8: output format
  bit  e5m2_inf;       // with out_fp8 and out_e5m2: overflow gives infinity, else saturates
  // band streaming (ext_io = 1)
  longint ext_in;      // external address of input pixel (0, 0), channel 0
  longint ext_out;     // external address of output pixel (0, 0), channel 0
  int  in_buf;         // input buffer 0 in 256-byte units
  int  in_buf_size;    // bytes per input buffer / 256
  int  out_buf;        // output buffer 0 in 256-byte units
  int  out_buf_size;   // bytes per output buffer / 256
  int  band_rows;      // output rows per band
  // result of the last check(): 0, or the BF16 alignment, INT4 or band-streaming check
  // code and its descriptor word (the other checks are not given a code here)
  int  chk_code;   // BF16 alignment, INT4 or band-streaming check that failed, else 0
  int  chk_word;
  int  dchk_code;  // any check that failed (command processor chapter's code), else 0
  int  dchk_word;
  int  rsvd_bits;      // word 0 [15:10] ORed in by to_bits() (descriptor-check tests)

  // element sizes in bytes of the input (dtype) and of the output and residual (out_fmt)
  function int ein();
    return dtype ? 2 : 1;
  endfunction
  function int eout();
    return out_fmt ? 2 : 1;
  endfunction
  function bit is_pool();
    return opcode == OP_POOL;
  endfunction
  function int cp();
    return (in_c + 3) / 4 * 4;
  endfunction
  function int kdim();
    return kh * kw * cp();
  endfunction
  function int kc();
    return kdim() / 4;
  endfunction
  function int br();
    return (out_c + 3) / 4;
  endfunction
  function int pixels();
    return out_h * out_w;
  endfunction
  // INT4 weights: group size G in K elements, groups per output channel NG = ceil(K/G),
  // the scale table's byte address and its end (formats chapter, Scale table).
  function int gsize();
    return 32 << wt_gsel;
  endfunction
  function int ngroups();
    return (kdim() + gsize() - 1) / gsize();
  endfunction
  function longint scale_addr();
    return 256 * longint'(scale_base);
  endfunction
  function longint scale_end();
    return scale_addr() + longint'(br() - 1) * scale_pitch + 8 * longint'(ngroups());
  endfunction
  // Byte address of the scale record of block row b and group g.
  function longint scale_rec(int b, int g);
    return scale_addr() + longint'(b) * scale_pitch + 8 * g;
  endfunction
  // Tile columns per K-slice for a window of win_ch INT8 K elements (dataflow chapter,
  // Loop nest): win_ch/4 with INT8 operands, win_ch/8 with BF16, and with INT4 weights
  // at most G/4, so a K-slice never spans two groups.
  function int ks_cols(int win_ch);
    int ks = win_ch / ein() / 4;
    if (wt_int4 && gsize() / 4 < ks) ks = gsize() / 4;
    return ks;
  endfunction
  // binary32 accumulators: BF16 or FP8 operands or INT4 weights (the output path's "BF16
  // operands" steps and the parameter records' FP32 meaning)
  function bit fp_acc();
    return dtype == DT_BF16 || wt_int4 || fp8;
  endfunction
  // The output record is the BF16-output one (FP32 scale, BF16 clip bounds and table):
  // BF16 or FP8 output.
  function bit bf_rec();
    return out_fmt || out_fp8;
  endfunction
  // Word 0 [15:10] as the descriptor holds them.
  function bit [5:0] fp8_bits();
    return {e5m2_inf, out_e5m2, out_fp8, wt_e5m2, act_e5m2, fp8};
  endfunction
  // Bits of word 0 [15:10] that are fields of this command (formats chapter, FP8 layers):
  // none in a DMA or pool command; in a compute command fp8 and out_fp8, act_e5m2 and
  // wt_e5m2 with fp8, out_e5m2 with out_fp8, e5m2_inf with out_fp8 and out_e5m2.
  static function bit [5:0] fp8_field_mask(bit compute, bit [5:0] v);
    bit [5:0] m = 0;
    if (!compute) return 0;
    m[0] = 1;
    m[3] = 1;
    m[1] = v[0];
    m[2] = v[0];
    m[4] = v[3];
    m[5] = v[3] & v[4];
    return m;
  endfunction
  static function int out_dim(int in_d, int pad, int dl, int k, int s);
    int num = in_d + 2 * pad - dl * (k - 1) - 1;
    if (num < 0) return 0;
    return num / s + 1;
  endfunction

  // ---------------------------------------------------------------- band geometry
  // Input rows one band's windows span: (band_rows-1)*stride + dil*(kh-1) + 1.
  function int in_span();
    return (band_rows - 1) * stride + dil * (kh - 1) + 1;
  endfunction
  // Halo rows: input rows a band shares with the next one (0 when bands do not overlap).
  function int halo();
    int h = in_span() - band_rows * stride;
    return (h > 0) ? h : 0;
  endfunction
  function int n_bands();
    return (band_rows < 1) ? 0 : (out_h + band_rows - 1) / band_rows;
  endfunction
  function int band_y0(int n);
    return n * band_rows;
  endfunction
  function int band_nrows(int n);
    int y0 = band_y0(n);
    return (out_h - y0 < band_rows) ? out_h - y0 : band_rows;
  endfunction
  // First input row of band n, and one past its last (r1 <= r0: nothing to load).
  function int band_r0(int n);
    int r = band_y0(n) * stride - pad_top;
    return (r > 0) ? r : 0;
  endfunction
  function int band_r1(int n);
    int r = band_y0(n) * stride - pad_top + in_span();
    return (r < in_h) ? r : in_h;
  endfunction
  // Scratchpad byte address of input / output buffer b (0 or 1).
  function longint ib(int b);
    return 256 * (longint'(in_buf) + b * longint'(in_buf_size));
  endfunction
  function longint ob(int b);
    return 256 * (longint'(out_buf) + b * longint'(out_buf_size));
  endfunction

  function bit [DESC_BITS-1:0] to_bits();
    cmp_desc_t d;
    d = '0;
    d.w0.opcode = 8'(opcode);
    d.w0.irq_en = irq_en;
    d.w0.wait_prev = wait_prev;
    d.w0.tag = 16'(tag);
    d.w0.rsvd = 6'(rsvd_bits) | fp8_bits();
    d.mode = 2'(mode);
    d.wt_int4 = wt_int4;
    d.wt_gsel = 3'(wt_gsel);
    d.scale_base = 12'(scale_base);
    d.scale_pitch = 12'(scale_pitch);
    d.dtype = dtype;
    d.out_fmt = out_fmt;
    d.act = 2'(act);
    d.residual_en = residual_en;
    d.ext_io = ext_io;
    d.kh = 3'(kh);
    d.kw = 3'(kw);
    d.stride = 2'(stride);
    d.dil = 4'(dil);
    d.pad_top = 3'(pad_top);
    d.pad_left = 3'(pad_left);
    d.in_base = 20'(in_base);
    d.in_h = 16'(in_h);
    d.in_w = 16'(in_w);
    d.in_c = 16'(in_c);
    d.in_pix_pitch = 16'(in_pix_pitch);
    d.in_row_pitch = 20'(in_row_pitch);
    d.out_base = 20'(out_base);
    d.out_h = 16'(out_h);
    d.out_w = 16'(out_w);
    d.out_c = 16'(out_c);
    d.out_pix_pitch = 16'(out_pix_pitch);
    d.out_row_pitch = 20'(out_row_pitch);
    d.wt_base = 20'(wt_base);
    d.wt_tiles = 20'(wt_tiles);
    d.wt_val_bytes = 20'(wt_val_bytes);
    d.param_base = 20'(param_base);
    d.res_base = 20'(res_base);
    d.pad_value = 16'(pad_value);
    d.in_buf = 12'(in_buf);
    d.in_buf_size = 12'(in_buf_size);
    d.out_buf = 12'(out_buf);
    d.out_buf_size = 12'(out_buf_size);
    d.band_rows = 12'(band_rows);
    if (ext_io) begin
      d.in_base = ext_in[19:0];
      d.in_base_hi = ext_in[31:20];
      d.ext_in_hi = ext_in[39:32];
      d.out_base = ext_out[19:0];
      d.out_base_hi = ext_out[31:20];
      d.ext_out_hi = ext_out[39:32];
    end
    return d;
  endfunction

  function void from_bits(bit [DESC_BITS-1:0] b);
    cmp_desc_t d;
    d = b;
    opcode = d.w0.opcode;
    irq_en = d.w0.irq_en;
    wait_prev = d.w0.wait_prev;
    tag = d.w0.tag;
    rsvd_bits = 0;
    {e5m2_inf, out_e5m2, out_fp8, wt_e5m2, act_e5m2, fp8} = d.w0.rsvd;
    mode = d.mode;
    wt_int4 = d.wt_int4;
    wt_gsel = d.wt_gsel;
    scale_base = d.scale_base;
    scale_pitch = d.scale_pitch;
    dtype = d.dtype;
    out_fmt = d.out_fmt;
    act = d.act;
    residual_en = d.residual_en;
    ext_io = d.ext_io;
    kh = d.kh;
    kw = d.kw;
    stride = d.stride;
    dil = d.dil;
    pad_top = d.pad_top;
    pad_left = d.pad_left;
    in_base = d.in_base;
    in_h = d.in_h;
    in_w = d.in_w;
    in_c = d.in_c;
    in_pix_pitch = d.in_pix_pitch;
    in_row_pitch = d.in_row_pitch;
    out_base = d.out_base;
    out_h = d.out_h;
    out_w = d.out_w;
    out_c = d.out_c;
    out_pix_pitch = d.out_pix_pitch;
    out_row_pitch = d.out_row_pitch;
    wt_base = d.wt_base;
    wt_tiles = d.wt_tiles;
    wt_val_bytes = d.wt_val_bytes;
    param_base = d.param_base;
    res_base = d.res_base;
    pad_value = d.pad_value;
    in_buf = d.in_buf;
    in_buf_size = d.in_buf_size;
    out_buf = d.out_buf;
    out_buf_size = d.out_buf_size;
    band_rows = d.band_rows;
    ext_in = {d.ext_in_hi, d.in_base_hi, d.in_base};
    ext_out = {d.ext_out_hi, d.out_base_hi, d.out_base};
    // reserved fields of words 1..15 are checked by the caller on the raw bits
  endfunction

  // Lowest descriptor word (32-bit, 1..15) of b holding a set bit under mask m, or -1.
  static function int lowest_word(bit [DESC_BITS-1:0] b, bit [DESC_BITS-1:0] m);
    for (int w = 0; w < DESC_BITS / 32; w++) if ((b[32*w +: 32] & m[32*w +: 32]) != 0) return w;
    return -1;
  endfunction

  // Reserved bits of compute and pool descriptors (command processor chapter): word 0
  // [15:10] but for the FP8 fields of a compute command (fp8_fields, fp8_field_mask),
  // word 1 [7:6]; without ext_io (and always for a pool command) also the band
  // fields, words 2, 5, 6, 9, 10, 11, 12 [31:20] and word 15 [31:16]; without wt_int4
  // (and always for a pool command) wt_gsel (word 1 [5:3]), scale_base (word 13 [31:20])
  // and scale_pitch (word 14 [31:20]); in a pool command also wt_int4 (word 1 [2]).
  static function bit [DESC_BITS-1:0] rsvd_mask(bit band_fields, bit int4_fields = 0,
                                                bit pool = 0, bit [5:0] fp8_fields = 0);
    cmp_desc_t m;
    m = '0;
    m.w0.rsvd = ~fp8_fields;
    m.rsvd1 = '1;
    if (!int4_fields) begin
      m.wt_gsel = '1;
      m.scale_base = '1;
      m.scale_pitch = '1;
    end
    if (pool) m.wt_int4 = 1'b1;
    if (!band_fields) begin
      m.in_base_hi = '1;
      m.in_buf = '1;
      m.out_base_hi = '1;
      m.out_buf = '1;
      m.in_buf_size = '1;
      m.out_buf_size = '1;
      m.band_rows = '1;
      m.ext_in_hi = '1;
      m.ext_out_hi = '1;
    end
    return m;
  endfunction

  // Descriptor checks of the formats chapter for compute and pool, in the order and with
  // the codes of the command processor chapter's table: dchk_code and dchk_word (the word
  // of the failing field) name the first one that fails; chk_code and chk_word name it
  // only when it is a BF16 alignment or band-streaming check. Returns 1 when valid.
  function bit check(bit [DESC_BITS-1:0] b, longint spm_bytes);
    int rw;
    chk_code = 0;
    chk_word = 0;
    dchk_code = 0;
    dchk_word = 0;
    if (opcode != OP_COMPUTE && opcode != OP_POOL) return fail(DCHK_OPCODE, 0);
    rw = lowest_word(b, rsvd_mask(ext_io && opcode == OP_COMPUTE,
                                  wt_int4 && opcode == OP_COMPUTE, opcode == OP_POOL,
                                  fp8_field_mask(opcode == OP_COMPUTE, b[15:10])));
    if (rw >= 0) return fail(DCHK_RSVD, rw);
    if (ext_io && opcode == OP_POOL) return fail(DCHK_EXT_IO, 1);
    if (opcode == OP_COMPUTE && fp8 && dtype) return fail(DCHK_FP8_DTYPE, 0);
    if (opcode == OP_COMPUTE && fp8 && wt_int4) return fail(DCHK_FP8_INT4, 0);
    if (opcode == OP_COMPUTE && out_fp8 && out_fmt) return fail(DCHK_FP8_OUT_FMT, 0);
    if (opcode == OP_COMPUTE && mode == MODE_RSVD) return fail(DCHK_MODE, 1);
    if (opcode == OP_POOL && mode > POOL_GAVG) return fail(DCHK_POOL_MODE, 1);
    if (kh == 0) return fail(DCHK_KH, 1);
    if (kw == 0) return fail(DCHK_KW, 1);
    if (stride != 1 && stride != 2) return fail(DCHK_STRIDE, 1);
    if (opcode == OP_COMPUTE && (dil < 1 || dil > 8)) return fail(DCHK_DIL, 1);
    if (opcode == OP_POOL && dil != 1) return fail(DCHK_POOL_DIL, 1);
    if (in_h == 0) return fail(DCHK_IN_H, 3);
    if (in_w == 0) return fail(DCHK_IN_W, 3);
    if (in_c == 0) return fail(DCHK_IN_C, 4);
    if (out_h == 0) return fail(DCHK_OUT_H, 7);
    if (out_w == 0) return fail(DCHK_OUT_W, 7);
    if (out_c == 0) return fail(DCHK_OUT_C, 8);
    if (opcode == OP_COMPUTE && mode == MODE_MATMUL &&
        (kh != 1 || kw != 1 || stride != 1 || dil != 1 || pad_top != 0 || pad_left != 0))
      return fail(DCHK_MATMUL_SHAPE, 1);
    if (opcode == OP_COMPUTE && mode == MODE_DEPTHWISE && out_c != in_c)
      return fail(DCHK_DW_CHANNELS, 8);
    if (opcode == OP_POOL) begin
      if (out_c != in_c) return fail(DCHK_POOL_CHANNELS, 8);
      if (out_fmt != dtype) return fail(DCHK_POOL_OUT_FMT, 1);
      if (residual_en) return fail(DCHK_POOL_RESIDUAL, 1);
      if (mode == POOL_GAVG && (kh != 1 || kw != 1 || stride != 1 || pad_top != 0 ||
                                pad_left != 0)) return fail(DCHK_POOL_GSHAPE, 1);
      if (mode == POOL_GAVG && (out_h != 1 || out_w != 1)) return fail(DCHK_POOL_GOUT, 7);
    end
    if (!(opcode == OP_POOL && mode == POOL_GAVG)) begin
      if (out_h != out_dim(in_h, pad_top, dil, kh, stride)) return fail(DCHK_OUT_H_SIZE, 7);
      if (out_w != out_dim(in_w, pad_left, dil, kw, stride)) return fail(DCHK_OUT_W_SIZE, 7);
    end
    if (opcode == OP_COMPUTE && in_pix_pitch < cp() * ein()) return fail(DCHK_IN_PIX_PITCH, 4);
    if (cp() > 65535 || (opcode == OP_COMPUTE && longint'(kh * kw) * cp() / 4 > 65535))
      return fail(DCHK_K_RANGE, 4);
    chk_code = check_bf16();
    chk_word = bf16_chk_word(chk_code);
    if (chk_code == 0 && wt_int4 && opcode == OP_COMPUTE) begin
      chk_code = check_int4(spm_bytes);
      chk_word = int4_chk_word(chk_code);
    end
    if (chk_code == 0 && ext_io) begin
      chk_code = check_band(spm_bytes);
      chk_word = band_chk_word(chk_code);
    end
    dchk_code = chk_code;
    dchk_word = chk_word;
    return chk_code == 0;
  endfunction

  function bit fail(int code, int word);
    dchk_code = code;
    dchk_word = word;
    return 0;
  endfunction

  // BF16 element alignment (formats chapter, Descriptors; command processor chapter,
  // codes 0x60..0x69), in check order: the first failing check's code, or 0. With BF16
  // operands the input base (resident) or ext_in (ext_io), the input pitches and the
  // weight base (compute) are even; with BF16 output the output base (resident) or
  // ext_out (ext_io), the output pitches and, with residual_en, the residual base.
  function int check_bf16();
    if (dtype) begin
      if (!ext_io && in_base[0]) return DCHK_BF16_IN_BASE;
      if (in_pix_pitch[0]) return DCHK_BF16_IN_PIX;
      if (in_row_pitch[0]) return DCHK_BF16_IN_ROW;
      if (!is_pool() && wt_base[0]) return DCHK_BF16_WT_BASE;
      if (ext_io && ext_in[0]) return DCHK_BF16_EXT_IN;
    end
    if (out_fmt) begin
      if (!ext_io && out_base[0]) return DCHK_BF16_OUT_BASE;
      if (out_pix_pitch[0]) return DCHK_BF16_OUT_PIX;
      if (out_row_pitch[0]) return DCHK_BF16_OUT_ROW;
      if (residual_en && res_base[0]) return DCHK_BF16_RES_BASE;
      if (ext_io && ext_out[0]) return DCHK_BF16_EXT_OUT;
    end
    return 0;
  endfunction

  // Descriptor word holding the field of a BF16 alignment check.
  static function int bf16_chk_word(int code);
    case (code)
      DCHK_BF16_IN_BASE: return 2;
      DCHK_BF16_IN_PIX: return 4;
      DCHK_BF16_IN_ROW: return 5;
      DCHK_BF16_WT_BASE: return 10;
      DCHK_BF16_EXT_IN: return 2;
      DCHK_BF16_OUT_BASE: return 6;
      DCHK_BF16_OUT_PIX: return 8;
      DCHK_BF16_OUT_ROW: return 9;
      DCHK_BF16_RES_BASE: return 14;
      DCHK_BF16_EXT_OUT: return 6;
      default: return 0;
    endcase
  endfunction

  // INT4 weight checks of the formats chapter, in their order: wt_gsel <= 3, scale_pitch
  // a multiple of 8, scale_pitch >= 8*NG, the table end within the scratchpad.
  function int check_int4(longint spm_bytes);
    if (wt_gsel > GSEL_MAX) return DCHK_INT4_GSEL;
    if (scale_pitch % 8 != 0) return DCHK_SCALE_ALIGN;
    if (scale_pitch < 8 * ngroups()) return DCHK_SCALE_PITCH;
    if (scale_end() > spm_bytes) return DCHK_SCALE_RANGE;
    return 0;
  endfunction

  static function int int4_chk_word(int code);
    case (code)
      DCHK_INT4_GSEL: return 1;
      DCHK_SCALE_ALIGN: return 14;
      DCHK_SCALE_PITCH: return 14;
      DCHK_SCALE_RANGE: return 13;
      default: return 0;
    endcase
  endfunction

  // Descriptor word holding the field of a band-streaming check.
  static function int band_chk_word(int code);
    case (code)
      DCHK_BAND_ROWS: return 12;
      DCHK_EXT_OUT_PITCH: return 8;
      DCHK_EXT_IN_ROW: return 4;
      DCHK_EXT_OUT_ROW: return 8;
      DCHK_IN_BUF_RANGE: return 5;
      DCHK_OUT_BUF_RANGE: return 9;
      DCHK_IN_BUF_SIZE: return 10;
      DCHK_OUT_BUF_SIZE: return 11;
      DCHK_BUF_OVERLAP: return 9;
      DCHK_BUF_WEIGHTS: return 10;
      DCHK_BUF_PARAMS: return 13;
      DCHK_BUF_RESIDUAL: return 14;
      DCHK_BUF_SCALES: return 13;
      default: return 0;
    endcase
  endfunction

  // Half-open ranges [a0, a1) and [b0, b1) share a byte (computed without wrapping).
  static function bit overlap(longint a0, longint a1, longint b0, longint b1);
    return a0 < a1 && b0 < b1 && a0 < b1 && b0 < a1;
  endfunction

  // Band-streaming checks of the formats chapter, in their order: the first failing
  // check's code, or 0.
  function int check_band(longint spm_bytes);
    longint ir0 = ib(0);
    longint ir1 = ib(2);
    longint or0 = ob(0);
    longint or1 = ob(2);
    longint wt1 = longint'(wt_base) + ri_bbcsr::val_off(br(), wt_tiles) + wt_val_bytes;
    longint par1 = longint'(param_base) + 16 * out_c + ((act == ACT_PWL) ? 512 : 0);
    longint res1 = longint'(res_base) + longint'(out_h - 1) * out_row_pitch +
                   longint'(out_w) * out_pix_pitch;
    int in_rows = (in_span() < in_h) ? in_span() : in_h;
    int out_rows = (band_rows < out_h) ? band_rows : out_h;
    if (band_rows < 1) return DCHK_BAND_ROWS;
    if (out_pix_pitch != out_c * eout()) return DCHK_EXT_OUT_PITCH;
    if (longint'(in_w) * in_pix_pitch > 65535) return DCHK_EXT_IN_ROW;
    if (longint'(out_w) * out_pix_pitch > 65535) return DCHK_EXT_OUT_ROW;
    if (in_buf_size == 0 || ir1 > spm_bytes) return DCHK_IN_BUF_RANGE;
    if (out_buf_size == 0 || or1 > spm_bytes) return DCHK_OUT_BUF_RANGE;
    if (longint'(in_rows) * in_row_pitch > 256 * longint'(in_buf_size)) return DCHK_IN_BUF_SIZE;
    if (longint'(out_rows) * out_row_pitch > 256 * longint'(out_buf_size))
      return DCHK_OUT_BUF_SIZE;
    if (overlap(ir0, ir1, or0, or1)) return DCHK_BUF_OVERLAP;
    if (overlap(ir0, ir1, wt_base, wt1) || overlap(or0, or1, wt_base, wt1))
      return DCHK_BUF_WEIGHTS;
    if (overlap(ir0, ir1, param_base, par1) || overlap(or0, or1, param_base, par1))
      return DCHK_BUF_PARAMS;
    if (residual_en && (overlap(ir0, ir1, res_base, res1) || overlap(or0, or1, res_base, res1)))
      return DCHK_BUF_RESIDUAL;
    if (wt_int4 && (overlap(ir0, ir1, scale_addr(), scale_end()) ||
                    overlap(or0, or1, scale_addr(), scale_end())))
      return DCHK_BUF_SCALES;
    return 0;
  endfunction

  static function string fp8_name(bit e5m2);
    return e5m2 ? "e5m2" : "e4m3";
  endfunction

  function string sprint();
    return {$sformatf({"%s mode=%0d %s->%s in=%0dx%0dx%0d out=%0dx%0dx%0d k=%0dx%0d s=%0d ",
                      "d=%0d pad=%0d,%0d tiles=%0d vbytes=%0d act=%0d res=%0d"},
                     is_pool() ? "pool" : "compute", mode, dtype ? "bf16" : "int8",
                     out_fmt ? "bf16" : "int8", in_h, in_w, in_c, out_h, out_w, out_c, kh, kw,
                     stride, dil, pad_top, pad_left, wt_tiles, wt_val_bytes, act, residual_en),
            (fp8 ? $sformatf(" fp8 act=%s wt=%s", fp8_name(act_e5m2), fp8_name(wt_e5m2)) : ""),
            (out_fp8 ? $sformatf(" out=%s%s", fp8_name(out_e5m2),
                                 out_e5m2 ? (e5m2_inf ? "/inf" : "/sat") : "") : ""),
            (wt_int4 ? $sformatf(" int4 G=%0d NG=%0d scales=%05h pitch=%0d", gsize(),
                                 ngroups(), scale_addr(), scale_pitch) : ""),
            (ext_io ? $sformatf({" ext_in=%010h ext_out=%010h band_rows=%0d bands=%0d",
                                " halo=%0d ib=%05h+%0dx256 ob=%05h+%0dx256"}, ext_in, ext_out,
                               band_rows, n_bands(), halo(), ib(0), in_buf_size, ob(0),
                               out_buf_size) : "")};
  endfunction
endclass
