// ri_layer: a compute (or pool) command and a DMA command as transactions, with their
// 64-byte descriptor encoding (formats chapter, descriptors) and the descriptor checks.
class ri_layer;
  // word 0
  int  opcode = OP_COMPUTE;
  bit  irq_en;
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
  int  rsvd_bits;      // set non-zero to corrupt a reserved field (descriptor-check tests)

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
  static function int out_dim(int in_d, int pad, int dl, int k, int s);
    int num = in_d + 2 * pad - dl * (k - 1) - 1;
    if (num < 0) return 0;
    return num / s + 1;
  endfunction

  function bit [DESC_BITS-1:0] to_bits();
    cmp_desc_t d;
    d = '0;
    d.w0.opcode = 8'(opcode);
    d.w0.irq_en = irq_en;
    d.w0.tag = 16'(tag);
    d.w0.rsvd = 7'(rsvd_bits);
    d.mode = 2'(mode);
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
    return d;
  endfunction

  function void from_bits(bit [DESC_BITS-1:0] b);
    cmp_desc_t d;
    d = b;
    opcode = d.w0.opcode;
    irq_en = d.w0.irq_en;
    tag = d.w0.tag;
    rsvd_bits = d.w0.rsvd;
    mode = d.mode;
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
    // reserved fields of words 1..15 are checked by the caller on the raw bits
  endfunction

  // Descriptor checks of the formats chapter for compute and pool. Returns 1 when valid.
  // Pool commands: mode 0..2, in_c == out_c, out_fmt == dtype, no residual, dil 1;
  // global average (mode 2) has a 1x1 kernel, stride 1, no padding and a 1x1 output.
  function bit check(bit [DESC_BITS-1:0] b);
    cmp_desc_t d;
    d = b;
    if (d.w0.rsvd != 0 || d.rsvd1 != 0 || d.in_base_hi != 0 || d.in_buf != 0 ||
        d.out_base_hi != 0 || d.out_buf != 0 || d.in_buf_size != 0 || d.out_buf_size != 0 ||
        d.band_rows != 0 || d.rsvd13 != 0 || d.rsvd14 != 0 || d.ext_in_hi != 0 ||
        d.ext_out_hi != 0) return 0;
    if (opcode != OP_COMPUTE && opcode != OP_POOL) return 0;
    if (ext_io) return 0;
    if (in_h < 1 || in_w < 1 || in_c < 1 || out_h < 1 || out_w < 1 || out_c < 1) return 0;
    if (opcode == OP_POOL) begin
      if (mode > POOL_GAVG) return 0;
      if (in_c != out_c || out_fmt != dtype || residual_en || dil != 1) return 0;
      if (mode == POOL_GAVG)
        return kh == 1 && kw == 1 && stride == 1 && pad_top == 0 && pad_left == 0 &&
               out_h == 1 && out_w == 1;
      if (kh < 1 || kh > 7 || kw < 1 || kw > 7) return 0;
      if (stride != 1 && stride != 2) return 0;
      if (out_h != out_dim(in_h, pad_top, dil, kh, stride)) return 0;
      if (out_w != out_dim(in_w, pad_left, dil, kw, stride)) return 0;
      return 1;
    end
    if (mode == MODE_RSVD) return 0;
    if (kh < 1 || kh > 7 || kw < 1 || kw > 7) return 0;
    if (stride != 1 && stride != 2) return 0;
    if (dil < 1 || dil > 8) return 0;
    if (mode == MODE_MATMUL && (kh != 1 || kw != 1 || stride != 1 || dil != 1 ||
                                pad_top != 0 || pad_left != 0)) return 0;
    if (mode == MODE_DEPTHWISE && out_c != in_c) return 0;
    if (out_h != out_dim(in_h, pad_top, dil, kh, stride)) return 0;
    if (out_w != out_dim(in_w, pad_left, dil, kw, stride)) return 0;
    if (in_pix_pitch < cp() * ein()) return 0;
    return 1;
  endfunction

  function string sprint();
    return $sformatf({"%s mode=%0d %s->%s in=%0dx%0dx%0d out=%0dx%0dx%0d k=%0dx%0d s=%0d ",
                      "d=%0d pad=%0d,%0d tiles=%0d vbytes=%0d act=%0d res=%0d"},
                     is_pool() ? "pool" : "compute", mode, dtype ? "bf16" : "int8",
                     out_fmt ? "bf16" : "int8", in_h, in_w, in_c, out_h, out_w, out_c, kh, kw,
                     stride, dil, pad_top, pad_left, wt_tiles, wt_val_bytes, act, residual_en);
  endfunction
endclass
