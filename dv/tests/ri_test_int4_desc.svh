// ri_test_int4_desc: the INT4 descriptor checks of the formats chapter (Descriptors:
// reserved fields and the INT4 weight checks; command processor chapter, codes 0x70..0x73
// and 0x5C). A valid resident INT4 convolution (two or three weight groups, two block rows
// or more) runs first; then, in one ring, one descriptor per check, each derived from the
// valid one with one field broken so that this check is the first to fail:
//   0x70 wt_gsel 4 and 7; 0x71 scale_pitch not a multiple of 8; 0x72 scale_pitch below
//   8*NG; 0x73 the table end past the scratchpad; 0x5C (band streaming, after 0x5B) an
//   input buffer pair over the scale table;
// the check order: 0x70 before 0x71 before 0x72 before 0x73, a BF16 element-alignment
// check (0x66) before 0x70, 0x70 before the band-streaming checks (band_rows 0), 0x5B
// before 0x5C; and the reserved fields: wt_gsel, scale_base or scale_pitch set without
// wt_int4 (DCHK_RSVD, words 1, 13, 14), wt_int4 on a pool command (word 1). Then the
// valid command again, with its scale table moved to the end of the scratchpad so that
// the table ends exactly at the scratchpad size (accepted), and stored. Every broken
// descriptor must complete ABORTED with class DESC and err_info[7:0] the chapter's code
// (err_info[15:8] the word for DCHK_RSVD); err_info and err_addr are also compared with
// the model. The test fails when the model does not reject a variant with the check it
// was built for, or when a variant could not be built.
class ri_test_int4_desc extends ri_test_err_base;
  localparam int DCHK_RSVD = 'h02;
  int    codes[$];   // expected code per queued variant
  int    words[$];   // expected word (-1: from the model only)
  int    vidx[$];    // ring index per variant
  string vname[$];

  function new(ri_env e, string n);
    super.new(e, n);
    ring_log2 = 5;
  endfunction

  function ri_layer dup(ri_layer l);
    ri_layer v = new();
    v.from_bits(l.to_bits());
    return v;
  endfunction

  // Queues variant v, expected to fail check code (word: the expected descriptor word, or
  // -1 to take the model's).
  function void variant(ri_layer v, int code, int word, string what);
    v.tag = tag_next++;
    if (v.check(v.to_bits(), CFG.SPM_BYTES))
      ri_log::error($sformatf("int4_desc: variant '%s' passes the model's checks", what));
    else if (v.dchk_code != code || (word >= 0 && v.dchk_word != word))
      ri_log::error($sformatf("int4_desc: variant '%s' fails check %02h word %0d, built for %02h %0d",
                              what, v.dchk_code, v.dchk_word, code, word));
    else ri_log::info($sformatf("int4_desc: variant '%s' (check %02h word %0d)", what, code,
                                v.dchk_word));
    vidx.push_back(next_idx());
    codes.push_back(code);
    words.push_back(word);
    vname.push_back(what);
    add(v.to_bits());
  endfunction

  // Like variant() on raw descriptor bits (reserved fields the layer class cannot set).
  function void variant_raw(bit [DESC_BITS-1:0] d, int code, int word, string what);
    ri_layer v = new();
    d[31:16] = 16'(tag_next++);
    v.from_bits(d);
    if (v.check(d, CFG.SPM_BYTES))
      ri_log::error($sformatf("int4_desc: variant '%s' passes the model's checks", what));
    else if (v.dchk_code != code || v.dchk_word != word)
      ri_log::error($sformatf("int4_desc: variant '%s' fails check %02h word %0d, built for %02h %0d",
                              what, v.dchk_code, v.dchk_word, code, word));
    else ri_log::info($sformatf("int4_desc: variant '%s' (check %02h word %0d)", what, code, word));
    vidx.push_back(next_idx());
    codes.push_back(code);
    words.push_back(word);
    vname.push_back(what);
    add(d);
  endfunction

  // Queues the first candidate the model rejects with code; fails when none does.
  function void pick(ri_layer c[$], int code, string what);
    foreach (c[i])
      if (!c[i].check(c[i].to_bits(), CFG.SPM_BYTES) && c[i].dchk_code == code) begin
        variant(c[i], code, -1, what);
        return;
      end
    ri_log::error({"int4_desc: no variant '", what, "' could be built"});
  endfunction

  function int tbl_len(ri_layer l);
    return (l.br() - 1) * l.scale_pitch + 8 * l.ngroups();
  endfunction

  // A band-streaming variant of l: band_rows 1, dense output pixels, buffers placed at
  // 256-byte units ib and ob (pairs), sized for one band.
  function ri_layer band(ri_layer l, int ib, int ob);
    ri_layer v = dup(l);
    int in_rows;
    v.ext_io = 1;
    v.residual_en = 0;
    v.band_rows = 1;
    v.ext_in = 40'h12_0000_0000;
    v.ext_out = 40'h12_0010_0000;
    v.out_pix_pitch = v.out_c * v.eout();
    v.out_row_pitch = v.out_w * v.out_pix_pitch;
    in_rows = (v.in_span() < v.in_h) ? v.in_span() : v.in_h;
    v.in_buf_size = (in_rows * v.in_row_pitch + 255) / 256;
    v.out_buf_size = (v.out_row_pitch + 255) / 256;
    v.in_buf = ib;
    v.out_buf = ob;
    return v;
  endfunction

  virtual task body();
    ri_layer l;
    ri_layer v;
    int gs = 32 << $urandom_range(2);
    bit dt = $urandom_range(1);
    int free_u;   // first free 256-byte unit above the operands
    int ng;
    int len;
    byte unsigned tbl[];
    // the valid layer: two or three groups, two block rows or more
    spm_next = 0;
    l = ri_test_int4::mk(MODE_CONV, 1, ri_test_int4::cp_for(1, gs, 3, 0),
                         (CFG.NUM_LANES < 16) ? 12 : 24, gs, dt);
    l.residual_en = 0;
    l = queue_feat(l, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
    ng = l.ngroups();
    len = tbl_len(l);
    free_u = (spm_next + 255) / 256 + 1;
    ri_log::info($sformatf("int4_desc: valid layer G=%0d NG=%0d BR=%0d table %05h pitch %0d len %0d",
                           l.gsize(), ng, l.br(), 256 * l.scale_base, l.scale_pitch, len));
    // 0x70: wt_gsel above 3
    v = dup(l);
    v.wt_gsel = 4;
    variant(v, ri_layer::DCHK_INT4_GSEL, -1, "wt_gsel 4");
    v = dup(l);
    v.wt_gsel = 7;
    variant(v, ri_layer::DCHK_INT4_GSEL, -1, "wt_gsel 7");
    // 0x71: scale_pitch not a multiple of 8
    v = dup(l);
    v.scale_pitch = l.scale_pitch + 4;
    variant(v, ri_layer::DCHK_SCALE_ALIGN, -1, "scale_pitch not a multiple of 8");
    // 0x72: scale_pitch below 8*NG
    v = dup(l);
    v.scale_pitch = 8 * ng - 8;
    variant(v, ri_layer::DCHK_SCALE_PITCH, -1, "scale_pitch below 8*NG");
    // 0x73: the table end past the scratchpad (the lowest such scale_base, else the top)
    begin
      ri_layer c[$];
      int sb = (CFG.SPM_BYTES - len) / 256 + 1;
      v = dup(l);
      v.scale_base = (sb > 4095) ? 4095 : sb;
      c.push_back(v);
      v = dup(l);
      v.scale_base = 4095;
      v.scale_pitch = 4088;
      c.push_back(v);
      pick(c, ri_layer::DCHK_SCALE_RANGE, "scale table past the scratchpad");
    end
    // order among the INT4 checks and against the BF16 alignment and band checks
    v = dup(l);
    v.wt_gsel = 5;
    v.scale_pitch = l.scale_pitch + 1;
    variant(v, ri_layer::DCHK_INT4_GSEL, -1, "wt_gsel 5 and a misaligned pitch");
    v = dup(l);
    v.scale_pitch = 8 * ng - 4;
    variant(v, ri_layer::DCHK_SCALE_ALIGN, -1, "pitch misaligned and below 8*NG");
    v = dup(l);
    v.scale_pitch = 8 * ng - 8;
    v.scale_base = 4095;
    variant(v, ri_layer::DCHK_SCALE_PITCH, -1, "pitch below 8*NG and table at the top");
    v = dup(l);
    v.out_fmt = 1;
    v.out_pix_pitch = 2 * l.out_c + 1;
    v.out_row_pitch = 2 * v.out_pix_pitch * l.out_w;
    v.wt_gsel = 4;
    variant(v, ri_layer::DCHK_BF16_OUT_PIX, -1, "odd BF16 output pitch and wt_gsel 4");
    v = band(l, free_u, free_u + 64);
    v.band_rows = 0;
    v.wt_gsel = 4;
    variant(v, ri_layer::DCHK_INT4_GSEL, -1, "band_rows 0 and wt_gsel 4");
    // 0x5C: the scale table moved to a free region, an input buffer pair over it
    begin
      ri_layer c[$];
      int tu = free_u;                   // table unit
      int nt = (len + 255) / 256;
      for (int d = 0; d < nt; d++) begin
        v = band(l, 0, 0);
        v.scale_base = tu;
        v.in_buf = tu + d;
        v.out_buf = tu + nt + 2 * v.in_buf_size + 1;
        c.push_back(v);
      end
      pick(c, ri_layer::DCHK_BUF_SCALES, "an input buffer pair over the scale table");
      // the same with the residual over the output pair: 0x5B first
      for (int i = 0; i < c.size(); i++) begin
        c[i].residual_en = 1;
        c[i].res_base = 256 * c[i].out_buf;
      end
      pick(c, ri_layer::DCHK_BUF_RESIDUAL, "residual and scale table both under buffers");
      // not overlapping: must pass
      v = band(l, 0, 0);
      v.scale_base = tu;
      v.in_buf = tu + nt;
      v.out_buf = v.in_buf + 2 * v.in_buf_size;
      if (!v.check(v.to_bits(), CFG.SPM_BYTES))
        ri_log::error($sformatf("int4_desc: buffers beside the scale table rejected (%02h)",
                                v.dchk_code));
    end
    // reserved fields, set in the raw descriptor bits (word w bit b is bit 32*w + b)
    begin
      ri_layer l8 = dup(l);
      bit [DESC_BITS-1:0] d;
      l8.wt_int4 = 0;
      l8.wt_gsel = 0;
      l8.scale_base = 0;
      l8.scale_pitch = 0;
      d = l8.to_bits();
      d[32 + 3 +: 3] = 3'd1;
      variant_raw(d, DCHK_RSVD, 1, "wt_gsel without wt_int4");
      d = l8.to_bits();
      d[32 * 13 + 20 +: 12] = 12'(l.scale_base);
      variant_raw(d, DCHK_RSVD, 13, "scale_base without wt_int4");
      d = l8.to_bits();
      d[32 * 14 + 20 +: 12] = 12'(l.scale_pitch);
      variant_raw(d, DCHK_RSVD, 14, "scale_pitch without wt_int4");
    end
    begin
      ri_gen_layer gl = new();
      ri_layer p = gl.make_pool(POOL_MAX, 2, 2, 0, DT_INT8, 4);
      bit [DESC_BITS-1:0] d;
      p.param_base = l.param_base;
      p.in_base = l.in_base;
      p.out_base = l.out_base;
      d = p.to_bits();
      d[32 + 2] = 1'b1;
      variant_raw(d, DCHK_RSVD, 1, "wt_int4 on a pool command");
    end
    // the valid command again, its table moved so that it ends at the scratchpad's end
    begin
      int top = CFG.SPM_BYTES - len;
      tbl = new[len];
      foreach (tbl[i]) tbl[i] = env.mem.rd(feat_sc_ext + i);
      v = dup(l);
      v.tag = tag_next++;
      if (top % 256 != 0 || top < 256 * free_u) begin
        ri_log::info($sformatf({"int4_desc: table of %0d bytes cannot end at the scratchpad ",
                                "end on a 256-byte unit; moved to the top unit instead"}, len));
        top = (CFG.SPM_BYTES - len) / 256 * 256;
      end
      v.scale_base = top / 256;
      if (!v.check(v.to_bits(), CFG.SPM_BYTES))
        ri_log::error($sformatf("int4_desc: table ending at %0d rejected (%02h)", top + len,
                                v.dchk_code));
      begin
        ri_dma_op op = new();
        longint ea = ext_alloc(len);
        env.put_ext(ea, tbl);
        op.dir = 0;
        op.ext_addr = ea;
        op.spm_addr = top;
        op.row_bytes = len;
        add_dma(op);
        // a defined guard up to the scratchpad's end: the decoder reads whole scratchpad
        // words, and a word's sub-words past the table would otherwise hold the RAM's
        // random contents (an uncorrectable word), as queue_layer's guard avoids elsewhere
        if (top + len < CFG.SPM_BYTES) begin
          ri_dma_op gop = new();
          longint ga = ext_alloc(CFG.SPM_BYTES - top - len);
          byte unsigned gz[] = new[CFG.SPM_BYTES - top - len];
          env.put_ext(ga, gz);
          gop.dir = 0;
          gop.ext_addr = ga;
          gop.spm_addr = top + len;
          gop.row_bytes = CFG.SPM_BYTES - top - len;
          add_dma(gop);
        end
      end
      add(v.to_bits());
      store_blob(l.out_base, l.out_h * l.out_row_pitch);
    end
    submit();
    foreach (env.model.exp_cpl[i])
      if (env.model.exp_cpl[i].rec.err_class == ERR_DESC) env.model.exp_cpl[i].check_detail = 1;
    wait_done();
    foreach (vidx[i])
      check_case(vname[i], vidx[i], CPL_ABORTED, ERR_DESC);
  endtask
endclass
