// ri_test_desc_bf16: the BF16 element-alignment descriptor checks (formats chapter,
// Descriptors; command processor chapter, codes 0x60..0x69). From valid descriptors (a
// resident BF16 matrix multiply with BF16 output and a BF16 residual, a BF16 max pool, a
// band-streaming BF16 convolution), each variant makes one field odd: in_base (0x60),
// in_pix_pitch (0x61), in_row_pitch (0x62), wt_base (0x63), ext_in (0x64), out_base
// (0x65), out_pix_pitch (0x66), out_row_pitch (0x67), res_base (0x68), ext_out (0x69);
// the pool command gets in_base, in_pix_pitch and out_row_pitch odd. Check-order cases
// make several fields odd at once (input row pitch, weight base, output base and residual
// base: 0x62; ext_out odd with band_rows 0: 0x69 before the band checks; INT8 operands
// with BF16 output, odd input pitch and output row pitch: 0x67). The model gives each
// rejected record (ABORTED, ERR_DESC, err_info {word, code}, err_addr the descriptor
// address); the test first checks that the model's code is the one the variant aims at
// (stimulus check), then compares the written records in full. The resident layer runs
// before and after the rejected descriptors, and an INT8 layer with odd pitches (no BF16
// tensor: no alignment check applies) runs between them, all against the model.
class ri_test_desc_bf16 extends ri_test_err_base;
  typedef struct {
    bit [DESC_BITS-1:0] d;
    int                 code;
    string              what;
  } var_s;

  var_s vars[$];

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // Queues variant v of a descriptor with the check code it must fail.
  function void variant(ri_layer v, int code, string what);
    var_s x;
    v.tag = tag_next++;
    x.d = v.to_bits();
    x.code = code;
    x.what = what;
    if (v.check(x.d, CFG.SPM_BYTES) || v.chk_code != code)
      ri_log::error($sformatf("stimulus: %s gives check code %02h in the model, not %02h", what,
                              v.chk_code, code));
    vars.push_back(x);
  endfunction

  function ri_layer copy(ri_layer l);
    ri_layer c = new();
    c.from_bits(l.to_bits());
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
    ri_layer base = new();
    ri_layer p;
    ri_layer x;
    ri_layer i8 = new();
    ri_gen_layer g = new();
    bit [DESC_BITS-1:0] good;
    int idx0;
    int c = (WBY == 32) ? 16 : 8;
    // ---- resident BF16 matrix multiply, BF16 output, BF16 residual (runs)
    base.mode = MODE_MATMUL;
    base.dtype = DT_BF16;
    base.out_fmt = 1;
    base.residual_en = 1;
    base.in_h = 2;
    base.in_w = 2;
    base.in_c = c;
    base.out_h = 2;
    base.out_w = 2;
    base.out_c = c;
    base.in_pix_pitch = 2 * base.cp();
    base.in_row_pitch = base.in_pix_pitch * 2 + 4;
    base.out_pix_pitch = 2 * c + 2;
    base.out_row_pitch = base.out_pix_pitch * 2 + 8;
    base = queue_feat(base, ri_gen_wmat::SP_RAND50);
    good = pending[pending.size() - 2];  // the compute command, before its store
    if (!base.check(good, CFG.SPM_BYTES)) ri_log::error("stimulus: the BF16 layer is not valid");
    // ---- INT8 operands and output with odd pitches (no alignment check applies; runs)
    i8.mode = MODE_CONV;
    i8.in_h = 3;
    i8.in_w = 3;
    i8.in_c = c - 1;
    i8.out_h = 3;
    i8.out_w = 3;
    i8.out_c = c;
    i8.in_pix_pitch = i8.cp() + 1;
    i8.in_row_pitch = i8.in_pix_pitch * 3 + 1;
    i8.out_pix_pitch = c + 1;
    i8.out_row_pitch = i8.out_pix_pitch * 3 + 1;
    void'(queue_feat(i8, ri_gen_wmat::SP_RAND50));
    submit();
    wait_done();
    // ---- resident variants, one field odd each
    x = copy(base);
    x.in_base++;
    variant(x, 'h60, "in_base odd");
    x = copy(base);
    x.in_pix_pitch++;
    variant(x, 'h61, "in_pix_pitch odd");
    x = copy(base);
    x.in_row_pitch++;
    variant(x, 'h62, "in_row_pitch odd");
    x = copy(base);
    x.wt_base++;
    variant(x, 'h63, "wt_base odd");
    x = copy(base);
    x.out_base++;
    variant(x, 'h65, "out_base odd");
    x = copy(base);
    x.out_pix_pitch++;
    variant(x, 'h66, "out_pix_pitch odd");
    x = copy(base);
    x.out_row_pitch++;
    variant(x, 'h67, "out_row_pitch odd");
    x = copy(base);
    x.res_base++;
    variant(x, 'h68, "res_base odd");
    // ---- check order: several odd fields, the first in order is reported
    x = copy(base);
    x.in_row_pitch++;
    x.wt_base++;
    x.out_base++;
    x.res_base++;
    variant(x, 'h62, "order: in_row_pitch, wt_base, out_base, res_base odd");
    x = copy(base);
    x.dtype = DT_INT8;
    x.in_pix_pitch = x.cp() + 1;
    x.out_row_pitch++;
    variant(x, 'h67, "order: INT8 operands, odd input pitch, BF16 output row pitch odd");
    // ---- BF16 max pool over the layer's input
    p = new();
    p.opcode = OP_POOL;
    p.mode = POOL_MAX;
    p.dtype = DT_BF16;
    p.out_fmt = 1;
    p.kh = 2;
    p.kw = 2;
    p.stride = 2;
    p.in_h = 2;
    p.in_w = 2;
    p.in_c = c;
    p.out_h = 1;
    p.out_w = 1;
    p.out_c = c;
    p.in_pix_pitch = base.in_pix_pitch;
    p.in_row_pitch = base.in_row_pitch;
    p.out_pix_pitch = base.out_pix_pitch;
    p.out_row_pitch = base.out_row_pitch;
    p.in_base = base.in_base;
    p.out_base = base.out_base;
    p.param_base = base.param_base;
    if (!p.check(p.to_bits(), CFG.SPM_BYTES)) ri_log::error("stimulus: the pool is not valid");
    x = copy(p);
    x.in_base++;
    variant(x, 'h60, "pool in_base odd");
    x = copy(p);
    x.in_pix_pitch++;
    variant(x, 'h61, "pool in_pix_pitch odd");
    x = copy(p);
    x.out_row_pitch++;
    variant(x, 'h67, "pool out_row_pitch odd");
    // ---- band-streaming BF16 convolution (descriptor only)
    g.dtype = DT_BF16;
    g.out_fmt = 1;
    g.fix_mode = MODE_CONV;
    g.max_hw = 5;
    g.max_c = (WBY == 32) ? 24 : 8;
    g.max_m = (WBY == 32) ? 16 : 8;
    void'(g.draw(x));
    g.make_band(x);
    x.wt_base = spm_alloc(64);
    x.wt_tiles = 1;
    x.wt_val_bytes = 8;
    x.param_base = spm_alloc(16 * x.out_c + 512);
    x.ext_in = ext_alloc(4096);
    x.ext_out = ext_alloc(4096);
    g.place_bufs(x, spm_next);
    if (!x.check(x.to_bits(), CFG.SPM_BYTES))
      ri_log::error($sformatf("stimulus: the band-streaming layer is not valid (code %02h)",
                              x.chk_code));
    begin
      ri_layer e = copy(x);
      e.ext_in++;
      variant(e, 'h64, "ext_in odd");
      e = copy(x);
      e.ext_out++;
      variant(e, 'h69, "ext_out odd");
      e = copy(x);
      e.in_pix_pitch++;
      e.ext_in++;
      variant(e, 'h61, "order: in_pix_pitch and ext_in odd");
      e = copy(x);
      e.ext_out++;
      e.band_rows = 0;
      variant(e, 'h69, "order: ext_out odd, band_rows 0");
    end
    // ---- submit the variants (in groups that fit the ring), then the resident layer again
    for (int i0 = 0; i0 < vars.size(); i0 += 8) begin
      int n = (vars.size() - i0 < 8) ? vars.size() - i0 : 8;
      idx0 = next_idx();
      for (int i = i0; i < i0 + n; i++) add(vars[i].d);
      submit();
      for (int i = i0; i < i0 + n; i++) begin
        int k = rec_k(idx0 + i - i0);
        cpl_rec_t r = env.model.exp_cpl[k].rec;
        if (r.status != CPL_ABORTED || r.err_class != ERR_DESC ||
            r.err_info != {16'h0, 8'(ri_layer::bf16_chk_word(vars[i].code)), 8'(vars[i].code)})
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
      ri_layer again = copy(base);
      again.tag = tag_next++;
      add(again.to_bits());
      store_blob(base.out_base, base.out_h * base.out_row_pitch);
      submit();
      wait_done();
    end
  endtask
endclass
