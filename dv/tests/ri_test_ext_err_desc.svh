// ri_test_ext_err_desc: the band-streaming descriptor checks (formats chapter,
// Descriptors: the last bullet of the checks, and ext_io on a pool; command processor
// chapter and ri_cp_pkg: codes 0x03 and 0x50..0x5B). One 3x3 streaming convolution with
// residual is laid out at the top of the scratchpad so that every limit is met exactly:
//   [residual] .. [weight image][input buffers 0, 1][parameter records][output buffers 0, 1]
// with the weight image ending where input buffer 0 starts, the input buffers ending where
// the records start, the records ending where output buffer 0 starts, output buffer 1
// ending at the end of the scratchpad, and both buffer sizes exactly one band
// (min(in_span, in_h) * in_row_pitch and band_rows * out_row_pitch bytes). That descriptor
// is accepted and runs; its outputs are checked against the model. Each rejected
// descriptor differs from it in one field (or two, to check the order of the checks) and
// must give a record with status ABORTED, class DESC, err_addr the descriptor address and
// err_info = {descriptor word [15:8], check code [7:0]}; the queue continues. Two more
// are resident commands (ext_io 0) with band fields set, which count as reserved (0x02,
// the lowest such word). A good DMA
// store (of the parameter records) runs after the rejections.
class ri_test_ext_err_desc extends ri_test_ext_err_base;
  typedef struct {
    bit [DESC_BITS-1:0] d;
    int                 word;
    int                 code;
    string              what;
  } bad_s;

  bad_s bad[$];

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function void reject(bit [DESC_BITS-1:0] d, int word, int code, string what);
    cmp_desc_t c = d;
    c.w0.tag = 16'(tag_next++);
    bad.push_back('{d: c, word: word, code: code, what: what});
  endfunction

  virtual task body();
    ext_s         s;
    ri_layer      l = conv1x1(8, 8, 16, 16);
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned res[];
    byte unsigned act[];
    int           top_u = CFG.SPM_BYTES / UNIT;
    int           lo;
    int           idx;
    cmp_desc_t    g;
    cmp_desc_t    c;
    // ---- the just-fitting layer
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.residual_en = 1;
    l.ext_io = 1;
    l.in_row_pitch = 128;  // 4 input rows per band (in_span) = 2 units
    l.out_row_pitch = 256;  // 2 output rows per band = 2 units, 128 bytes between rows
    s.l = l;
    s.band_rows = 2;
    s.in_buf_size = 2;
    s.out_buf_size = 2;
    if (in_units(l, 2) != 2 || out_units(l, 2) != 2 || 4 * l.in_row_pitch != 2 * UNIT)
      ri_log::error("test layout: buffers are not just fitting");
    operands(l, ri_gen_wmat::SP_DENSE, img, par, res);
    s.out_buf = top_u - 2 * s.out_buf_size;
    l.param_base = UNIT * s.out_buf - par.size();
    s.in_buf = l.param_base / UNIT - 2 * s.in_buf_size;
    if (l.param_base % UNIT != 0) ri_log::error("test layout: records not a whole unit");
    l.wt_base = UNIT * s.in_buf - img.size();
    if (img.size() != ri_bbcsr::val_off(l.br(), l.wt_tiles) + l.wt_val_bytes || l.wt_base % 4)
      ri_log::error("test layout: weight image size");
    l.res_base = (l.wt_base - res.size()) & ~15;
    lo = (l.res_base & ~(UNIT - 1)) - UNIT;
    spm_fill(lo, CFG.SPM_BYTES - lo);
    void'(load_bytes(l.wt_base, img));
    void'(load_bytes(l.param_base, par));
    void'(load_bytes(l.res_base, res));
    act = new[l.in_h * l.in_row_pitch];
    foreach (act[i]) act[i] = 8'($urandom);
    s.ext_in = ext_alloc(act.size() + 64);
    env.put_ext(s.ext_in, act);
    s.ext_out = ext_alloc(l.out_h * l.out_row_pitch + 64);
    s.nbands = 4;
    l.tag = tag_next++;
    s.idx = next_idx();
    g = ext_bits(s);
    add(g);
    ri_log::info($sformatf({"just-fitting layer %s: residual %05h, weights %05h..%05h, ",
                            "in_buf %0d (2x%0d), records %05h, out_buf %0d (2x%0d), end %05h"},
                           l.sprint(), l.res_base, l.wt_base, wt_end(l), s.in_buf,
                           s.in_buf_size, l.param_base, s.out_buf, s.out_buf_size,
                           CFG.SPM_BYTES));
    submit();
    wait_done();
    check_case("just-fitting streaming layer", s.idx, CPL_OK, ERR_NONE);
    // ---- rejected descriptors, one check each, in check order
    begin
      ri_layer p = new();  // a valid 2x2 max pool, asking for band streaming
      p.opcode = OP_POOL;
      p.mode = POOL_MAX;
      p.kh = 2;
      p.kw = 2;
      p.stride = 2;
      p.in_h = 4;
      p.in_w = 4;
      p.in_c = 8;
      p.out_h = 2;
      p.out_w = 2;
      p.out_c = 8;
      p.in_pix_pitch = 8;
      p.in_row_pitch = 32;
      p.out_pix_pitch = 8;
      p.out_row_pitch = 16;
      p.param_base = l.param_base;
      p.in_base = lo;
      p.out_base = lo + 256;
      p.ext_io = 1;
      reject(p.to_bits(), 1, 8'h03, "pool with ext_io");
    end
    c = g;
    c.ext_io = 0;  // the band fields count as reserved: the lowest is in_base_hi
    reject(c, 2, 8'h02, "ext_io 0 with the band fields set");
    c = g;
    c.ext_io = 0;
    c.in_base = 20'(lo);
    c.in_base_hi = 0;
    c.out_base = 20'(lo + 1024);
    c.out_base_hi = 0;
    c.ext_in_hi = 0;
    c.ext_out_hi = 0;
    c.in_buf = 0;
    c.in_buf_size = 0;
    c.out_buf = 0;
    c.out_buf_size = 0;
    reject(c, 12, 8'h02, "ext_io 0 with band_rows set");
    c = g;
    c.band_rows = 0;
    reject(c, 12, 8'h50, "band_rows 0");
    c = g;
    c.band_rows = 0;
    c.in_buf_size = 0;
    reject(c, 12, 8'h50, "band_rows 0 and in_buf_size 0 (first check wins)");
    c = g;
    c.out_pix_pitch = 16'(l.out_c + 1);
    reject(c, 8, 8'h51, "out_pix_pitch not out_c elements");
    c = g;
    c.in_pix_pitch = 16'(65536 / l.in_w);
    reject(c, 4, 8'h52, "in_w * in_pix_pitch = 65536");
    c = g;
    c.out_c = 16'(65536 / l.out_w);
    c.out_pix_pitch = 16'(65536 / l.out_w);
    reject(c, 8, 8'h53, "out_w * out_pix_pitch = 65536");
    c = g;
    c.in_buf_size = 0;
    reject(c, 5, 8'h54, "in_buf_size 0");
    c = g;
    c.in_buf = 12'(top_u - 2 * s.in_buf_size + 1);
    reject(c, 5, 8'h54, "input buffer 1 past the scratchpad by one unit");
    c = g;
    c.out_buf_size = 0;
    reject(c, 9, 8'h55, "out_buf_size 0");
    c = g;
    c.out_buf = 12'(s.out_buf + 1);
    reject(c, 9, 8'h55, "output buffer 1 past the scratchpad by one unit");
    c = g;
    c.in_buf_size = 12'(s.in_buf_size - 1);
    reject(c, 10, 8'h56, "input buffer one unit short of a band");
    c = g;
    c.in_buf_size = 12'(s.in_buf_size - 1);
    c.wt_val_bytes = 20'(l.wt_val_bytes + 300);
    reject(c, 10, 8'h56, "input buffer short and weights overlapping (first check wins)");
    c = g;
    c.band_rows = 7;  // in_span 9 > in_h 8: 8 input rows, 4 units
    c.in_buf_size = 3;
    reject(c, 10, 8'h56, "band_rows 7: input buffer one unit short of in_h rows");
    c = g;
    c.out_buf_size = 12'(s.out_buf_size - 1);
    reject(c, 11, 8'h57, "output buffer one unit short of a band");
    c = g;
    c.band_rows = 7;  // the input buffer holds min(in_span, in_h) rows: passes 0x56
    c.in_buf_size = 4;
    reject(c, 11, 8'h57, "band_rows 7: input buffer of in_h rows fits, output short");
    c = g;
    c.out_buf = 12'(s.in_buf + 2 * s.in_buf_size - 1);
    reject(c, 9, 8'h58, "output buffers overlap input buffer 1 by one unit");
    c = g;
    c.wt_val_bytes = 20'(l.wt_val_bytes + 1);
    reject(c, 10, 8'h59, "weight image one byte into input buffer 0");
    c = g;
    c.out_buf = 12'(s.in_buf - 2 * s.out_buf_size);
    reject(c, 10, 8'h59, "output buffers over the end of the weight image");
    c = g;
    c.param_base = 20'(l.param_base - 16);
    reject(c, 13, 8'h5A, "parameter records 16 bytes into input buffer 1");
    c = g;
    c.act = 2'(ACT_PWL);
    reject(c, 13, 8'h5A, "activation table after the records over output buffer 0");
    c = g;
    c.res_base = 20'(UNIT * s.out_buf + 8);
    reject(c, 14, 8'h5B, "residual tensor inside the output buffers");
    // in batches of at most 12 ring slots; the queue continues after every rejection
    clear_first();
    for (int b0 = 0; b0 < bad.size(); b0 += 12) begin
      int idx0 = next_idx();
      int nb = (bad.size() - b0 < 12) ? bad.size() - b0 : 12;
      for (int i = 0; i < nb; i++) add(bad[b0+i].d);
      if (b0 + nb == bad.size()) void'(store_from(l.param_base, 256));
      submit();
      // the model's prediction (compared by the scoreboard) must be the chapter's
      for (int i = 0; i < nb; i++) begin
        ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx0 + i)];
        if (e.rec.status != CPL_ABORTED || e.rec.err_class != ERR_DESC || !e.check_detail ||
            e.rec.err_info != 32'((bad[b0+i].word << 8) | bad[b0+i].code) ||
            {e.rec.err_addr_hi, e.rec.err_addr_lo} != 40'(slot_desc(idx0 + i)))
          ri_log::error($sformatf("%s: model predicts status %0d class %0d info %08h, %s",
                                  bad[b0+i].what, e.rec.status, e.rec.err_class,
                                  e.rec.err_info, "not the chapter's check"));
      end
      wait_done();
      for (int i = 0; i < nb; i++)
        check_case(bad[b0+i].what, idx0 + i, CPL_ABORTED, ERR_DESC);
      if (b0 == 0) check_log_case("first rejection", ERR_DESC, SRC_CP);
    end
  endtask

  // Ring address of the descriptor of index idx.
  function longint slot_desc(int idx);
    return ring_base + 64 * (idx & ((1 << ring_log2) - 1));
  endfunction
endclass
