// ri_test_fp8_desc: the FP8 descriptor rules (formats chapter, FP8 layers; command
// processor chapter, codes 0x78..0x7A). A valid resident FP8 convolution (E5M2
// activations, E4M3 weights, E5M2 output with overflow to infinity) runs before and after
// the rejected descriptors, against the model. Variants, each with the code and word it
// must fail with: fp8 with dtype = 1 (0x78), fp8 with wt_int4 = 1 (0x79), out_fp8 with
// out_fmt = 1 (0x7A); the check order (0x78 before 0x79 and 0x7A, 0x79 before 0x7A, 0x78
// before a kernel-size error, 0x7A before the BF16 alignment checks, a reserved format bit
// before 0x78); a format bit without its enabling field (act_e5m2 or wt_e5m2 without fp8,
// out_e5m2 without out_fp8, e5m2_inf without out_e5m2 or without out_fp8: 0x02, word 0);
// each of the six bits in a DMA and in a pool command (0x02, word 0). The model gives each
// rejected record (ABORTED, ERR_DESC, err_info {word, code}, err_addr the descriptor
// address); the test first checks that the model's code is the one the variant aims at,
// then compares the written records in full.
class ri_test_fp8_desc extends ri_test_err_base;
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

  function void variant_raw(bit [DESC_BITS-1:0] d, int code, int word, string what);
    var_s x;
    ri_layer v = new();
    ri_dma_op op = new();
    bit ok;
    int got;
    int gw;
    d[31:16] = 16'(tag_next++);
    if (d[7:0] == OP_DMA) begin
      ok = op.check(d, CFG.SPM_BYTES);
      got = op.chk_code;
      gw = op.chk_word;
    end else begin
      v.from_bits(d);
      ok = v.check(d, CFG.SPM_BYTES);
      got = v.dchk_code;
      gw = v.dchk_word;
    end
    if (ok || got != code || gw != word)
      ri_log::error($sformatf("stimulus: %s gives code %02h word %0d in the model, not %02h/%0d",
                              what, got, gw, code, word));
    x.d = d;
    x.code = code;
    x.word = word;
    x.what = what;
    vars.push_back(x);
  endfunction

  function void variant(ri_layer v, int code, string what);
    variant_raw(v.to_bits(), code, 0, what);
  endfunction

  function ri_layer copy(ri_layer l);
    ri_layer c = new();
    c.from_bits(l.to_bits());
    return c;
  endfunction

  function void detail_of(int k);
    ri_exp_cpl_s c = env.model.exp_cpl[k];
    longint ca = slot(int'(c.rec.desc_index));
    c.check_detail = 1;
    env.model.exp_cpl[k] = c;
    for (int i = 4; i < 15; i++) env.model.exp_dontcare.delete(ca + i);
  endfunction

  virtual task body();
    ri_layer base = new();
    ri_layer x;
    ri_layer p;
    ri_dma_op op = new();
    ri_gen_layer gp = new();
    bit [DESC_BITS-1:0] d;
    int idx0;
    int c = (WBY == 32) ? 16 : 8;
    // ---- valid FP8 3x3 convolution, E5M2 activations, E4M3 weights, E5M2 output (runs)
    base.mode = MODE_CONV;
    base.kh = 3;
    base.kw = 3;
    base.pad_top = 1;
    base.pad_left = 1;
    base.fp8 = 1;
    base.act_e5m2 = 1;
    base.out_fp8 = 1;
    base.out_e5m2 = 1;
    base.e5m2_inf = 1;
    base.in_h = 3;
    base.in_w = 3;
    base.in_c = c;
    base.out_h = 3;
    base.out_w = 3;
    base.out_c = c;
    base.in_pix_pitch = base.cp() + 1;
    base.in_row_pitch = base.in_pix_pitch * 3 + 1;
    base.out_pix_pitch = c + 1;
    base.out_row_pitch = base.out_pix_pitch * 3 + 1;
    spm_next = 0;
    base = queue_feat(base, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
    // ---- the combination checks
    x = copy(base);
    x.dtype = DT_BF16;
    variant(x, 'h78, "fp8 with dtype 1");
    x = copy(base);
    x.wt_int4 = 1;
    x.scale_pitch = 64;
    variant(x, 'h79, "fp8 with wt_int4");
    x = copy(base);
    x.out_fmt = 1;
    variant(x, 'h7A, "out_fp8 with out_fmt 1");
    // ---- check order
    x = copy(base);
    x.dtype = DT_BF16;
    x.wt_int4 = 1;
    x.out_fmt = 1;
    variant(x, 'h78, "order: 0x78 before 0x79 and 0x7A");
    x = copy(base);
    x.wt_int4 = 1;
    x.out_fmt = 1;
    variant(x, 'h79, "order: 0x79 before 0x7A");
    x = copy(base);
    x.dtype = DT_BF16;
    x.kh = 0;
    variant(x, 'h78, "order: 0x78 before the kernel check");
    x = copy(base);
    x.fp8 = 0;
    x.act_e5m2 = 0;
    x.dtype = DT_BF16;
    x.out_fmt = 1;
    x.in_base = 1;
    variant(x, 'h7A, "order: 0x7A before the BF16 alignment checks");
    x = copy(base);
    x.dtype = DT_BF16;
    x.out_e5m2 = 0;  // e5m2_inf without out_e5m2
    variant(x, 'h02, "order: reserved format bit before 0x78");
    // ---- format bits without their enabling field
    x = copy(base);
    x.fp8 = 0;
    variant(x, 'h02, "act_e5m2 without fp8");
    x = copy(base);
    x.fp8 = 0;
    x.act_e5m2 = 0;
    x.wt_e5m2 = 1;
    variant(x, 'h02, "wt_e5m2 without fp8");
    x = copy(base);
    x.out_fp8 = 0;
    x.e5m2_inf = 0;
    variant(x, 'h02, "out_e5m2 without out_fp8");
    x = copy(base);
    x.out_e5m2 = 0;
    variant(x, 'h02, "e5m2_inf without out_e5m2");
    x = copy(base);
    x.out_fp8 = 0;
    x.out_e5m2 = 0;
    variant(x, 'h02, "e5m2_inf without out_fp8");
    // ---- the six bits in DMA and pool commands
    op.dir = 0;
    op.ext_addr = ext_alloc(4096);
    op.spm_addr = 0;
    op.row_bytes = 64;
    p = gp.make_pool(POOL_MAX, 2, 2, 0, DT_INT8, c);
    p.in_base = base.in_base;
    p.out_base = base.out_base;
    p.param_base = base.param_base;
    for (int i = 0; i < 6; i++) begin
      d = op.to_bits();
      d[10 + i] = 1'b1;
      variant_raw(d, 'h02, 0, $sformatf("DMA with word 0 bit %0d", 10 + i));
      d = p.to_bits();
      d[10 + i] = 1'b1;
      variant_raw(d, 'h02, 0, $sformatf("pool with word 0 bit %0d", 10 + i));
    end
    // ---- submit the variants in groups that fit the ring, then the valid layer again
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
      for (int i = i0; i < i0 + n; i++) check_case(vars[i].what, idx0 + i - i0, CPL_ABORTED,
                                                   ERR_DESC);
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
