// ri_test_desc_int4: the INT4-weight descriptor checks (formats chapter, Descriptors and
// Scale table; command processor chapter, codes 0x70..0x73 and 0x5C) and the reserved
// INT4 fields. From an INT4 matrix multiply descriptor (96 input channels, 8 output
// channels: BR = 2, NG = ceil(96/G)) each variant breaks one field: wt_gsel 4 and 7
// (0x70), a scale pitch not a multiple of 8 (0x71), below 8*NG (0x72: NG 3, 2 with G = 64
// by the ceiling, 512 with 16384 channels, pitch 0), a table end 8 bytes past the
// scratchpad (0x73); order cases with two broken fields (0x70 before 0x71, 0x71 before
// 0x72, 0x72 before 0x73, the BF16 alignment 0x61 before 0x70, the output channel count
// 0x2A before 0x70); reserved fields (wt_gsel, scale_base, scale_pitch without wt_int4:
// words 1, 13, 14; wt_int4 in a pool command: word 1). Boundary cases that pass every
// INT4 check are made band-streaming commands with band_rows 0, so they must fail 0x50
// and not an INT4 code: a table ending exactly at the scratchpad end, scale_pitch equal
// to 8*NG, NG = 511 with scale_pitch 4088, wt_gsel 3. A generated band-streaming
// convolution with its scale table moved into the input buffer, then into the output
// buffer, fails 0x5C. The expected code and word of every variant are written here from
// the formats chapter; the model must give the same (stimulus check), and the written
// records are compared in full with the model's. INT8 layers run before and after the
// rejected descriptors against the model (no INT4 command is executed).
class ri_test_desc_int4 extends ri_test_err_base;
  typedef struct {
    bit [DESC_BITS-1:0] d;
    int                 code;
    int                 word;
    string              what;
  } var_s;

  var_s vars[$];

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // Queues variant v with the check code and descriptor word it must fail.
  function void variant(ri_layer v, int code, int word, string what);
    var_s x;
    v.tag = tag_next++;
    x.d = v.to_bits();
    x.code = code;
    x.word = word;
    x.what = what;
    if (v.check(x.d, CFG.SPM_BYTES) || v.dchk_code != code || v.dchk_word != word)
      ri_log::error($sformatf("stimulus: %s gives check %02h word %0d in the model, not %02h %0d",
                              what, v.dchk_code, v.dchk_word, code, word));
    vars.push_back(x);
  endfunction

  function ri_layer copy(ri_layer l);
    ri_layer c = new();
    c.from_bits(l.to_bits());
    return c;
  endfunction

  // Band streaming with band_rows 0: the first band check fails, after every INT4 check.
  function ri_layer band0(ri_layer l);
    ri_layer c = copy(l);
    c.ext_io = 1;
    c.band_rows = 0;
    c.in_buf = 1;
    c.in_buf_size = 1;
    c.out_buf = 3;
    c.out_buf_size = 1;
    return c;
  endfunction

  // The model predicts err_info and err_addr of these records: compare them in full.
  function void detail_of(int k);
    ri_exp_cpl_s c = env.model.exp_cpl[k];
    longint ca = slot(int'(c.rec.desc_index));
    c.check_detail = 1;
    env.model.exp_cpl[k] = c;
    for (int i = 4; i < 15; i++) env.model.exp_dontcare.delete(ca + i);
  endfunction

  virtual task body();
    ri_layer     base = new();
    ri_layer     x;
    ri_layer     i8 = new();
    ri_gen_layer g = new();
    int          units = CFG.SPM_BYTES / 256;
    int          idx0;
    // ---- INT8 matrix multiply (runs before and after)
    i8.mode = MODE_MATMUL;
    i8.in_h = 2;
    i8.in_w = 2;
    i8.in_c = 8;
    i8.out_h = 2;
    i8.out_w = 2;
    i8.out_c = 8;
    i8.in_pix_pitch = 8;
    i8.in_row_pitch = 16;
    i8.out_pix_pitch = 8;
    i8.out_row_pitch = 16;
    i8 = queue_feat(i8, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
    // ---- INT4 matrix multiply descriptor (never executed): K = 96, M = 8 (BR = 2)
    base.mode = MODE_MATMUL;
    base.in_h = 2;
    base.in_w = 2;
    base.in_c = 96;
    base.out_h = 2;
    base.out_w = 2;
    base.out_c = 8;
    base.in_pix_pitch = 96;
    base.in_row_pitch = 192;
    base.out_pix_pitch = 8;
    base.out_row_pitch = 16;
    base.in_base = 0;
    base.out_base = 1024;
    base.wt_base = 2048;
    base.wt_tiles = 1;
    base.wt_val_bytes = 8;
    base.param_base = 4096;
    base.wt_int4 = 1;
    base.wt_gsel = 0;  // G = 32: NG = 3
    base.scale_base = 24;
    base.scale_pitch = 24;
    if (!base.check(base.to_bits(), CFG.SPM_BYTES))
      ri_log::error($sformatf("stimulus: the INT4 descriptor is not valid (code %02h)",
                              base.dchk_code));
    // ---- one INT4 check each
    x = copy(base);
    x.wt_gsel = 4;
    variant(x, 'h70, 1, "wt_gsel 4");
    x = copy(base);
    x.wt_gsel = 7;
    variant(x, 'h70, 1, "wt_gsel 7");
    x = copy(base);
    x.scale_pitch = 28;
    variant(x, 'h71, 14, "scale_pitch 28 (not a multiple of 8)");
    x = copy(base);
    x.scale_pitch = 16;
    variant(x, 'h72, 14, "scale_pitch 16 below 8*NG = 24");
    x = copy(base);
    x.scale_pitch = 0;
    variant(x, 'h72, 14, "scale_pitch 0");
    x = copy(base);
    x.wt_gsel = 1;  // G = 64: NG = ceil(96/64) = 2
    x.scale_pitch = 8;
    variant(x, 'h72, 14, "G 64, scale_pitch 8 below 8*NG = 16");
    x = copy(base);
    x.in_c = 16384;  // G = 32: NG = 512, 8*NG = 4096 above any 12-bit pitch
    x.in_pix_pitch = 16384;
    x.in_row_pitch = 32768;
    x.scale_pitch = 4088;
    variant(x, 'h72, 14, "NG 512 with scale_pitch 4088");
    x = copy(base);
    x.scale_base = units - 1;  // S + (BR-1)*240 + 24 = SPM + 8
    x.scale_pitch = 240;
    variant(x, 'h73, 13, "scale table end 8 bytes past the scratchpad");
    // ---- check order
    x = copy(base);
    x.wt_gsel = 4;
    x.scale_pitch = 4;
    variant(x, 'h70, 1, "order: wt_gsel 4 and scale_pitch 4");
    x = copy(base);
    x.scale_pitch = 12;
    variant(x, 'h71, 14, "order: scale_pitch 12 misaligned and below 8*NG");
    x = copy(base);
    x.scale_pitch = 16;
    x.scale_base = units - 1;
    x.out_c = 16 * 4;  // BR = 16: the table also ends past the scratchpad
    x.out_pix_pitch = 64;
    x.out_row_pitch = 128;
    variant(x, 'h72, 14, "order: scale_pitch below 8*NG and table past the scratchpad");
    x = copy(base);
    x.dtype = DT_BF16;
    x.in_pix_pitch = 2 * 96 + 1;
    x.in_row_pitch = 2 * x.in_pix_pitch + 2;
    x.wt_gsel = 5;
    variant(x, 'h61, 4, "order: BF16 in_pix_pitch odd before wt_gsel 5");
    x = copy(base);
    x.out_c = 0;
    x.wt_gsel = 4;
    variant(x, 'h2A, 8, "order: out_c 0 before wt_gsel 4");
    // ---- reserved INT4 fields
    x = copy(base);
    x.wt_int4 = 0;
    x.wt_gsel = 1;
    variant(x, 'h02, 1, "wt_gsel without wt_int4");
    x = copy(base);
    x.wt_int4 = 0;
    x.wt_gsel = 0;
    x.scale_pitch = 0;
    variant(x, 'h02, 13, "scale_base without wt_int4");
    x = copy(base);
    x.wt_int4 = 0;
    x.scale_base = 0;
    variant(x, 'h02, 14, "scale_pitch without wt_int4");
    begin
      ri_layer p = new();
      p.opcode = OP_POOL;
      p.mode = POOL_MAX;
      p.kh = 2;
      p.kw = 2;
      p.stride = 2;
      p.in_h = 2;
      p.in_w = 2;
      p.in_c = 8;
      p.out_h = 1;
      p.out_w = 1;
      p.out_c = 8;
      p.in_pix_pitch = 8;
      p.in_row_pitch = 16;
      p.out_pix_pitch = 8;
      p.out_row_pitch = 8;
      p.out_base = 1024;
      p.param_base = 4096;
      if (!p.check(p.to_bits(), CFG.SPM_BYTES)) ri_log::error("stimulus: the pool is not valid");
      x = copy(p);
      x.wt_int4 = 1;
      variant(x, 'h02, 1, "pool with wt_int4");
      x = copy(p);
      x.wt_int4 = 1;
      x.wt_gsel = 2;
      x.scale_base = 24;
      x.scale_pitch = 24;
      variant(x, 'h02, 1, "pool with wt_int4 and its fields");
      x = copy(p);
      x.scale_base = 24;
      variant(x, 'h02, 13, "pool with scale_base");
    end
    // ---- boundaries that pass every INT4 check: band streaming with band_rows 0 (0x50)
    x = copy(base);
    x.scale_base = units - 1;  // S + (BR-1)*232 + 24 = SPM exactly
    x.scale_pitch = 232;
    variant(band0(x), 'h50, 12, "table ending at the scratchpad end (band_rows 0)");
    x = copy(base);
    x.scale_pitch = 24;
    variant(band0(x), 'h50, 12, "scale_pitch equal to 8*NG (band_rows 0)");
    x = copy(base);
    x.in_c = 16352;  // G = 32: NG = 511
    x.in_pix_pitch = 16352;
    x.in_row_pitch = 32704;
    x.scale_pitch = 4088;
    variant(band0(x), 'h50, 12, "NG 511 with scale_pitch 4088 (band_rows 0)");
    x = copy(base);
    x.wt_gsel = 3;  // G = 256: NG = 1
    x.scale_pitch = 8;
    variant(band0(x), 'h50, 12, "wt_gsel 3, scale_pitch 8 (band_rows 0)");
    // ---- band streaming: the scale table inside a buffer region (0x5C)
    begin
      ri_layer b;
      ri_layer e;
      int      sc_bytes;
      g.fix_mode = MODE_CONV;
      g.max_hw = 5;
      g.max_c = (WBY == 32) ? 24 : 8;
      g.max_m = (WBY == 32) ? 16 : 8;
      void'(g.draw(b));
      g.make_band(b);
      b.wt_base = spm_alloc(64);
      b.wt_tiles = 1;
      b.wt_val_bytes = 8;
      b.param_base = spm_alloc(16 * b.out_c + 512);
      b.ext_in = ext_alloc(4096);
      b.ext_out = ext_alloc(4096);
      b.wt_int4 = 1;
      b.wt_gsel = 0;
      b.scale_pitch = 8 * b.ngroups();
      b.scale_base = 0;
      sc_bytes = int'(b.scale_end());  // the table's size with S = 0
      spm_next = (spm_next + 255) / 256 * 256;
      b.scale_base = spm_alloc(sc_bytes) / 256;
      g.place_bufs(b, spm_next);
      if (!b.check(b.to_bits(), CFG.SPM_BYTES))
        ri_log::error($sformatf("stimulus: the INT4 band-streaming layer is not valid (%02h)",
                                b.dchk_code));
      e = copy(b);
      e.scale_base = e.in_buf;
      variant(e, 'h5C, 13, "scale table in the input buffers");
      e = copy(b);
      e.scale_base = e.out_buf + e.out_buf_size;  // the second output buffer
      variant(e, 'h5C, 13, "scale table in the output buffers");
    end
    // ---- submit the variants (in groups that fit the ring), then the INT8 layer again
    for (int i0 = 0; i0 < vars.size(); i0 += 8) begin
      int n = (vars.size() - i0 < 8) ? vars.size() - i0 : 8;
      idx0 = next_idx();
      for (int i = i0; i < i0 + n; i++) add(vars[i].d);
      submit();
      for (int i = i0; i < i0 + n; i++) begin
        int k = rec_k(idx0 + i - i0);
        cpl_rec_t r = env.model.exp_cpl[k].rec;
        if (r.status != CPL_ABORTED || r.err_class != ERR_DESC ||
            r.err_info != {16'h0, 8'(vars[i].word), 8'(vars[i].code)})
          ri_log::error($sformatf("stimulus: model record of %s: status %0d class %0d info %08h",
                                  vars[i].what, r.status, r.err_class, r.err_info));
        detail_of(k);
      end
      wait_done();
      for (int i = i0; i < i0 + n; i++) begin
        int k = rec_k(idx0 + i - i0);
        cpl_rec_t r = env.model.exp_cpl[k].rec;
        check_case(vars[i].what, idx0 + i - i0, CPL_ABORTED, ERR_DESC);
      end
    end
    begin
      ri_layer again = copy(i8);
      again.tag = tag_next++;
      add(again.to_bits());
      store_blob(i8.out_base, i8.out_h * i8.out_row_pitch);
      submit();
      wait_done();
    end
  endtask
endclass
