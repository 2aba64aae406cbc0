// ri_test_int4: resident compute layers with INT4 weights and per-group BF16 scales (formats
// chapter, INT4 weights and Scale table; numerics chapter, INT4 weights) end to end: DMA
// loads of the operands, the command, the DMA store, records, all against the reference
// model (the scoreboard compares every stored byte, its poison and the records). Each run
// is one +PART; every layer also checks, from the accumulator's group stream (probe
// ri_int4_probe), that no group of an entry follows its group end in the next cycle and,
// for a resident non-depthwise layer, that the group ends and the null tiles among them
// are exactly those the dataflow chapter fixes (one per pixel group, block row and weight
// group; a null tile where the block row has no tile in the group-end K-slice), counted
// from the stored image read back by ri_int4_img.
//   +PART=layers  +WT=a8|a16 +MODE=0|1 +K=1|3: one layer per group size (G = 32, 64, 128,
//                 256, in a drawn order), K spanning two or three groups (sometimes a
//                 short last group), dense or random 50 % sparse weights (+SPARSITY),
//                 random output format, activation and residual.
//   +PART=odd     odd non-zero counts in every stored tile: zero padding nibbles, then
//                 junk in every padding nibble (the decoder ignores it), then a stored
//                 zero nibble taking the padding position of odd tiles (count made even,
//                 value bytes unchanged: VAL_BYTES counts ceil(count/2) bytes).
//   +PART=sparse  random 50 % zeros, absent tiles (2x2 blocks, runs, empty block rows,
//                 single non-zeros): the image must have absent tiles, rand50 about half
//                 zeros.
//   +PART=dw      depthwise 3x3 with G smaller than Cp and G larger than Cp (a group over
//                 several taps), W4A8 and W4A16: in each layer a block row has a tile in a
//                 group but none in its group-end K-slice (the union of block rows
//                 matters), and the group ends cover at least every (block row, group)
//                 with a tile.
//   +PART=scale   negative, subnormal (and other special) and zero scales on folded
//                 records (each layer asserts the named kind is in a record whose block row
//                 has stored elements in that group).
//   +PART=poison  RPOISON on the external copy of the scale table: a record whose block
//                 row has elements in its group (compute record POISONED, some but not all
//                 output lanes poisoned, as the model says), then a record of a block row
//                 without elements in its group (nothing poisoned: record OK).
//   +PART=b2b     (Vision-inference) one block row, one element per group, G = 32 (one
//                 K-slice per group), one pixel, W4A8 then W4A16: two group ends of the
//                 entry two cycles apart must occur (and never one cycle).
// +WT=a8|a16|mix selects the activation type (mix: alternating). Sizes stay within the
// Sensor-hub scratchpad.
class ri_test_int4 extends ri_test_feat_layer;
  localparam int HK_NONE = 0;
  localparam int HK_ODD = 1;     // every stored tile an odd count
  localparam int HK_B2B = 2;     // one element per group, channel 0, group-end K-slice
  localparam int HK_ABSENT = 3;  // block row hk_b without elements in group hk_g (< 0: all)
  string        part = "layers";
  string        wts = "a8";
  int           hook_kind;
  int           hk_b;
  int           hk_g;
  int           n_layer;
  ri_int4_probe prb4;
  ri_int4_img   img;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
    void'($value$plusargs("WT=%s", wts));
    prb4 = new(e);
    max_cycles = 3000000;
  endfunction

  // ---------------------------------------------------------------- shapes
  function bit dt_of(int i);
    if (wts == "a16") return DT_BF16;
    if (wts == "mix") return i % 2;
    return DT_INT8;
  endfunction

  static function int round4(int v);
    return (v + 3) / 4 * 4;
  endfunction

  static function int gsel_of(int gs);
    return (gs == 32) ? 0 : (gs == 64) ? 1 : (gs == 128) ? 2 : 3;
  endfunction

  // A resident layer: mode, k x k kernel (padding k/2, stride 1 or 2), Cp input channels
  // (in_c up to 3 below), out_c outputs, INT4 weights with group size gs, operands dt;
  // pixels limited so the input tensor stays within a budget of the scratchpad.
  static function ri_layer mk(int mode, int k, int cp, int out_c, int gs, bit dt,
                              int npix_max = 0);
    ri_layer l = new();
    int budget = (CFG.NUM_LANES < 16) ? 6144 : 65536;
    int e = dt ? 2 : 1;
    int hw = (CFG.NUM_LANES < 16) ? 4 : 8;
    int h;
    int w;
    int pe = $urandom_range(2);
    l.mode = mode;
    l.dtype = dt;
    l.wt_int4 = 1;
    l.wt_gsel = gsel_of(gs);
    l.kh = k;
    l.kw = k;
    l.stride = (k > 1 && $urandom_range(3) == 0) ? 2 : 1;
    l.pad_top = k / 2;
    l.pad_left = k / 2;
    l.in_c = cp - $urandom_range(3);
    if (l.in_c < 1) l.in_c = 1;
    do begin
      h = $urandom_range(hw, 1);
      w = $urandom_range(hw, 1);
    end while (h * w * (cp + pe) * e > budget && h * w > 1);
    if (npix_max > 0) begin
      h = 1;
      w = npix_max;
    end
    l.in_h = h;
    l.in_w = w;
    l.out_c = (mode == MODE_DEPTHWISE) ? l.in_c : out_c;
    l.out_h = ri_layer::out_dim(h, l.pad_top, 1, k, l.stride);
    l.out_w = ri_layer::out_dim(w, l.pad_left, 1, k, l.stride);
    l.out_fmt = $urandom_range(1);
    l.act = $urandom_range(2);
    l.residual_en = ($urandom_range(3) == 0);
    l.in_pix_pitch = (l.cp() + pe) * e;
    l.in_row_pitch = l.in_pix_pitch * w + 4 * $urandom_range(1);
    l.out_pix_pitch = (l.out_c + $urandom_range(1)) * l.eout();
    l.out_row_pitch = l.out_pix_pitch * l.out_w + 8 * $urandom_range(1);
    l.pad_value = dt ? (($urandom_range(1) != 0) ? 16'h0 : ri_gen_wmat::bf_normal()) :
        $urandom_range(255);
    return l;
  endfunction

  // Cp for a k x k layer whose K spans ng groups of gs (the last one short unless exact).
  static function int cp_for(int k, int gs, int ng, bit exact);
    int kk = k * k;
    int lo = round4(((ng - 1) * gs + 1 + kk - 1) / kk);
    int hi = (ng * gs / kk) / 4 * 4;
    if (exact && (ng * gs) % (4 * kk) == 0) return ng * gs / kk;
    if (hi < lo) return lo;
    return 4 * $urandom_range(hi / 4, lo / 4);
  endfunction

  // ---------------------------------------------------------------- weight hooks
  // A random non-zero INT4 value (-8..7).
  static function byte nz4();
    int v = $urandom_range(14);
    return byte'((v < 8) ? v - 8 : v - 7);
  endfunction

  // Element (m, k) of layer l may hold a weight (a real channel, not a padding channel).
  static function bit legal(ri_layer l, int m, int k);
    return m < l.out_c && k < l.kdim() && (k % l.cp()) < l.in_c &&
        (l.mode != MODE_DEPTHWISE || (k % l.cp()) == m);
  endfunction

  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    int kc = l.kc();
    if (!w.is_int4) ri_log::error("int4: the generated weight matrix is not an INT4 one");
    case (hook_kind)
      HK_ODD:
      for (int b = 0; b < l.br(); b++)
        for (int c = 0; c < kc; c++) begin
          int n = 0;
          int fr[$];
          int on[$];
          for (int e = 0; e < 16; e++) begin
            int m = 4 * b + e / 4;
            int k = 4 * c + e % 4;
            if (!legal(l, m, k)) continue;
            if (w.get(m, k) != 0) on.push_back(e);
            else fr.push_back(e);
          end
          if (on.size() == 0 || on.size() % 2 == 1) continue;
          if (fr.size() > 0) begin
            int e = fr[$urandom_range(fr.size() - 1)];
            w.set(4 * b + e / 4, 4 * c + e % 4, nz4());
          end else begin
            int e = on[$urandom_range(on.size() - 1)];
            w.set(4 * b + e / 4, 4 * c + e % 4, 0);
          end
        end
      HK_B2B:
      // one element per weight group: channel 0, in the group-end K-slice
      for (int m = 0; m < w.m; m++)
        for (int k = 0; k < w.k; k++) begin
          int s0;
          int s1;
          ri_int4_img::gend_cols(l, k / l.gsize(), s0, s1);
          w.set(m, k, (m == 0 && k / 4 == s1 - 1 && k % 4 == 0 && legal(l, m, k)) ? nz4() : 0);
        end
      HK_ABSENT:
      // block row hk_b without elements in group hk_g (every group when hk_g < 0)
      for (int m = 4 * hk_b; m < 4 * hk_b + 4 && m < w.m; m++)
        for (int k = 0; k < w.k; k++) if (hk_g < 0 || k / l.gsize() == hk_g) w.set(m, k, 0);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------- records
  function bit model_rec(int tag, output cpl_rec_t r);
    for (int i = env.model.exp_cpl.size() - 1; i >= 0; i--)
      if (env.model.exp_cpl[i].rec.tag == 16'(tag)) begin
        r = env.model.exp_cpl[i].rec;
        return 1;
      end
    return 0;
  endfunction

  // The model's record of layer l must have status st (and, for POISONED, poisoned lanes).
  function void expect_status(ri_layer l, int st, string what);
    cpl_rec_t r;
    if (!model_rec(l.tag, r)) begin
      ri_log::error($sformatf("%s: no expected record of the compute command", what));
      return;
    end
    if (int'(r.status) != st)
      ri_log::error($sformatf("%s: the model predicts status %0d class %0d info %08h, %s %0d",
                              what, r.status, r.err_class, r.err_info,
                              "the specification", st));
    else if (st == CPL_POISONED && r.poison_count == 0)
      ri_log::error($sformatf("%s: POISONED without poisoned lanes in the model", what));
    else ri_log::info($sformatf("%s: model record status %0d poison_count %0d nz_macs %0d",
                                what, r.status, r.poison_count, {r.nz_macs_hi, r.nz_macs_lo}));
  endfunction

  // Scale record (b, g) in the external copy of the table.
  function longint sc_rec_ext(ri_layer l, int b, int g);
    return feat_sc_ext + longint'(b) * l.scale_pitch + 8 * g;
  endfunction

  // ---------------------------------------------------------------- one layer
  // Queues layer l (weights through feat_hook with hook_kind), reads its image back.
  function ri_layer queue4(ri_layer l, ri_gen_wmat::sparsity_e sp, string what);
    spm_next = 0;
    l = queue_feat(l, sp);
    img = new();
    img.read(env.mem, l, feat_wt_ext);
    ri_log::info($sformatf({"int4 %s: G=%0d NG=%0d KS=%0d W4A%0d, %0d tiles (%0d odd), ",
                            "scale table %05h pitch %0d"}, what, l.gsize(), l.ngroups(),
                           ri_int4_img::ks_cols(l), l.dtype ? 16 : 8, img.ntiles, img.n_odd(),
                           256 * l.scale_base, l.scale_pitch));
    if (!l.wt_int4) ri_log::error({"int4 ", what, ": the queued command is not an INT4 one"});
    return l;
  endfunction

  // Submits the queued commands of layer l, checks the model's status, waits, checks the
  // group-end stream and samples the coverage.
  task run4(ri_layer l, ri_gen_wmat::sparsity_e sp, string what, int st = CPL_OK);
    prb4.clear();
    prb4.on = 1;
    submit();
    expect_status(l, st, what);
    sample_feat(l, int'(sp));
    wait_done();
    prb4.on = 0;
    check_stream(l, what);
  endtask

  function void check_stream(ri_layer l, string what);
    bit seen[5];
    int n_all;
    int n_null;
    ri_log::info($sformatf({"int4 %s: group stream %0d groups (%0d INT4), %0d group ends ",
                            "(%0d real, %0d null), %0d at distance 2, closest %0d"}, what,
                           prb4.n_grp, prb4.n_int4, prb4.n_gend, prb4.n_gend_real,
                           prb4.n_gend_null, prb4.n_b2b, prb4.min_dist));
    if (prb4.n_int4 == 0 || prb4.n_gend == 0)
      ri_log::error($sformatf("int4 %s: no INT4 group or no group end on the accumulator's %s",
                              what, "group stream"));
    if (!l.ext_io && l.mode != MODE_DEPTHWISE) begin
      img.exp_gends(l, n_all, n_null);
      if (prb4.n_gend != n_all || prb4.n_gend_null != n_null)
        ri_log::error($sformatf({"int4 %s: %0d group ends (%0d on null tiles), the dataflow ",
                                 "chapter gives %0d (%0d null) for %0d pixel groups, %0d block ",
                                 "rows, %0d groups"}, what, prb4.n_gend, prb4.n_gend_null,
                                n_all, n_null, ri_int4_img::n_pg(l), l.br(), l.ngroups()));
    end else if (l.mode == MODE_DEPTHWISE) begin
      int lo = img.min_gends(l);
      int hi = ri_int4_img::n_pg(l) * l.br() * l.ngroups();
      if (prb4.n_gend < lo || prb4.n_gend > hi)
        ri_log::error($sformatf({"int4 %s: %0d group ends, the block rows with tiles in their ",
                                 "groups need at least %0d (at most %0d)"}, what, prb4.n_gend,
                                lo, hi));
    end
    seen[ri_coverage::GE_REAL] = prb4.n_gend_real > 0;
    seen[ri_coverage::GE_NULL] = prb4.n_gend_null > 0;
    seen[ri_coverage::GE_LAST_SHORT] = ri_int4_img::short_last(l) && prb4.n_gend > 0;
    seen[ri_coverage::GE_FOLD_ABSENT] = img.fold_absent(l) && prb4.n_gend > 0;
    seen[ri_coverage::GE_B2B] = prb4.n_b2b > 0;
    env.cov.sample_gend(l, seen);
  endfunction

  // ---------------------------------------------------------------- parts
  task part_layers();
    int gs[$] = '{32, 64, 128, 256};
    int mode = (g.fix_mode >= 0) ? g.fix_mode : MODE_MATMUL;
    int k = (mode == MODE_MATMUL) ? 1 : (g.fix_k > 0) ? g.fix_k : 1;
    gs.shuffle();
    foreach (gs[i]) begin
      ri_layer l;
      int ng = (CFG.NUM_LANES < 16 && gs[i] >= 128) ? 2 : $urandom_range(3, 2);
      bit dt = dt_of(i);
      int mo = $urandom_range((CFG.NUM_LANES < 16) ? 12 : 40, 1);
      ri_gen_wmat::sparsity_e sp;
      string what;
      if (sps == "mix") sp = ($urandom_range(1) != 0) ? ri_gen_wmat::SP_DENSE : ri_gen_wmat::SP_RAND50;
      else sp = ri_gen_wmat::from_name(sps);
      l = mk(mode, k, cp_for(k, gs[i], ng, i == 0), mo, gs[i], dt);
      what = $sformatf("%s %0dx%0d G=%0d W4A%0d", (mode == MODE_MATMUL) ? "matmul" : "conv", k, k,
                       gs[i], dt ? 16 : 8);
      l = queue4(l, sp, what);
      if (l.gsize() != gs[i] || l.ngroups() < 2)
        ri_log::error($sformatf("int4 %s: layer has G=%0d and %0d groups", what, l.gsize(),
                                l.ngroups()));
      run4(l, sp, what);
    end
  endtask

  // Odd counts: zero padding, junk padding, then stored zero nibbles in the padding.
  task part_odd();
    for (int ph = 0; ph < 3; ph++) begin
      ri_layer l;
      int n = 0;
      int gs = 32 << $urandom_range(3);
      bit dt = dt_of(ph);
      string what = (ph == 0) ? "odd counts" : (ph == 1) ? "odd counts, junk padding" :
          "stored zero nibbles in the padding";
      int k = $urandom_range(1) ? 3 : 1;
      l = mk(MODE_CONV, k, cp_for(k, gs, 2, 0), $urandom_range((CFG.NUM_LANES < 16) ? 12 : 32, 2),
             gs, dt);
      hook_kind = (ph < 2) ? HK_ODD : HK_NONE;
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      hook_kind = HK_NONE;
      foreach (img.t[i]) begin
        ri_int4_img::tile_s x = img.t[i];
        if (ph == 0 && x.cnt % 2 == 1) n++;
        if (ph == 0 && x.cnt % 2 == 0)
          ri_log::error($sformatf("int4 odd: tile %0d has the even count %0d", i, x.cnt));
        if (ph == 1 && x.cnt % 2 == 1) begin
          // the high nibble of the tile's last value byte
          byte unsigned b[] = new[1];
          longint a = img.ea + x.voff + x.cnt / 2;
          b[0] = env.mem.rd(a);
          if (b[0][7:4] != 0)
            ri_log::error($sformatf("int4 odd: padding nibble of tile %0d is %0h, not zero", i,
                                    b[0][7:4]));
          b[0][7:4] = 4'($urandom_range(15, 1));
          ri_int4_img::patch(env, a, b);
          n++;
        end
        if (ph == 2 && x.cnt % 2 == 1) begin
          // the element after the tile's last one in bitmap order takes the padding
          // nibble (zero) as a stored value: pattern bit set, count + 1
          int last = 0;
          for (int e = 0; e < 16; e++) if (x.pat[15-e]) last = e;
          for (int e = last + 1; e < 16; e++)
            if (legal(l, 4 * x.b + e / 4, 4 * x.col + e % 4)) begin
              byte unsigned h[] = new[4];
              bit [15:0] p = x.pat | (16'h8000 >> e);
              h = '{p[7:0], p[15:8], 8'(x.cnt + 1), 8'((x.cnt + 1) >> 8)};
              ri_int4_img::patch(env, img.ea + x.hoff, h);
              n++;
              break;
            end
        end
      end
      ri_log::info($sformatf("int4 %s: %0d tiles", what, n));
      if (n == 0) ri_log::error($sformatf("int4 %s: no tile of the kind in the image", what));
      run4(l, ri_gen_wmat::SP_RAND50, what);
    end
  endtask

  task part_sparse();
    ri_gen_wmat::sparsity_e sps_[$] = '{ri_gen_wmat::SP_RAND50, ri_gen_wmat::SP_BLOCK,
                                       ri_gen_wmat::SP_RUNS, ri_gen_wmat::SP_EMPTY_ROWS,
                                       ri_gen_wmat::SP_SINGLE};
    foreach (sps_[i]) begin
      ri_layer l;
      int gs = 32 << $urandom_range(3);
      bit dt = dt_of(i);
      int k = (i % 2) ? 3 : 1;
      int nst = 0;
      int nleg = 0;
      string what = $sformatf("sparsity %s G=%0d W4A%0d", ri_gen_wmat::name(sps_[i]), gs,
                              dt ? 16 : 8);
      l = mk((k == 1) ? MODE_MATMUL : MODE_CONV, k, cp_for(k, gs, $urandom_range(3, 2), 0),
             $urandom_range((CFG.NUM_LANES < 16) ? 12 : 40, 5), gs, dt);
      // an empty block row for certain
      hk_b = $urandom_range(l.br() - 1);
      hk_g = -1;
      hook_kind = (sps_[i] == ri_gen_wmat::SP_EMPTY_ROWS) ? HK_ABSENT : HK_NONE;
      l = queue4(l, sps_[i], what);
      hook_kind = HK_NONE;
      for (int m = 0; m < l.out_c; m++)
        for (int kk = 0; kk < l.kdim(); kk++)
          if (legal(l, m, kk)) begin
            nleg++;
            if (img.stored(m, kk)) nst++;
          end
      ri_log::info($sformatf("int4 %s: %0d of %0d tiles stored, %0d of %0d elements", what,
                             img.ntiles, l.br() * l.kc(), nst, nleg));
      if (sps_[i] != ri_gen_wmat::SP_RAND50 && sps_[i] != ri_gen_wmat::SP_SINGLE &&
          img.ntiles >= l.br() * l.kc())
        ri_log::error($sformatf("int4 %s: no absent tile in the image", what));
      if (sps_[i] == ri_gen_wmat::SP_EMPTY_ROWS && img.row_n[hk_b] != 0)
        ri_log::error($sformatf("int4 %s: block row %0d not empty", what, hk_b));
      if (sps_[i] == ri_gen_wmat::SP_SINGLE)
        foreach (img.t[j])
          if (img.t[j].cnt != 1)
            ri_log::error($sformatf("int4 %s: tile %0d with count %0d", what, j, img.t[j].cnt));
      if (sps_[i] == ri_gen_wmat::SP_RAND50 && (nst * 100 < nleg * 35 || nst * 100 > nleg * 65))
        ri_log::error($sformatf("int4 %s: %0d of %0d elements stored, not about half", what,
                                nst, nleg));
      run4(l, sps_[i], what);
    end
  endtask

  // Depthwise: G below Cp and G above Cp, each with INT8 and BF16 activations; the shapes
  // make the group-end K-slice's channels miss some block rows of the group.
  task part_dw();
    int cps[4];
    int gss[4];
    if (CFG.NUM_LANES < 16) begin
      cps = '{40, 24, 40, 24};
      gss = '{32, 64, 32, 64};
    end else begin
      cps = '{160, 80, 80, 48};
      gss = '{128, 128, 64, 64};
    end
    foreach (cps[i]) begin
      ri_layer l;
      bit dt = i / 2;
      bit un = 0;
      string what = $sformatf("depthwise Cp=%0d G=%0d W4A%0d", cps[i], gss[i], dt ? 16 : 8);
      l = mk(MODE_DEPTHWISE, 3, cps[i], 0, gss[i], dt);
      l.in_c = cps[i];
      l.out_c = cps[i];
      l.out_pix_pitch = (l.out_c + $urandom_range(1)) * l.eout();
      l.out_row_pitch = l.out_pix_pitch * l.out_w;
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      for (int gi = 0; gi < l.ngroups(); gi++)
        for (int b = 0; b < l.br(); b++) begin
          int c0;
          int c1;
          int s0;
          int s1;
          ri_int4_img::grp_cols(l, gi, c0, c1);
          ri_int4_img::gend_cols(l, gi, s0, s1);
          if (img.has_tile(b, c0, c1) && !img.has_tile(b, s0, s1)) un = 1;
        end
      if ((gss[i] < l.cp()) != (i % 2 == 0) || l.ngroups() < 2)
        ri_log::error($sformatf("int4 %s: not the intended shape (%0d groups)", what,
                                l.ngroups()));
      if (!un)
        ri_log::error($sformatf({"int4 %s: no block row has a tile in a group but none in its ",
                                 "group-end K-slice (the union case is not exercised)"}, what));
      run4(l, ri_gen_wmat::SP_RAND50, what);
    end
  endtask

  // Scales: negative, special (subnormal), zero.
  task part_scale();
    ri_gen_params::scale_kind_e kinds[3] = '{ri_gen_params::SC_NEG, ri_gen_params::SC_SPECIAL,
                                             ri_gen_params::SC_ZERO};
    string names[3] = '{"negative", "subnormal", "zero"};
    foreach (kinds[i]) begin
      ri_layer l;
      int gs = 32 << $urandom_range(3);
      bit dt = dt_of(i);
      int n = 0;
      int nall = 0;
      string what = $sformatf("%s scales G=%0d W4A%0d", names[i], gs, dt ? 16 : 8);
      int k = $urandom_range(1) ? 3 : 1;
      l = mk(MODE_CONV, k, cp_for(k, gs, $urandom_range(3, 2), 0),
             $urandom_range((CFG.NUM_LANES < 16) ? 12 : 32, 4), gs, dt);
      scale_kind = kinds[i];
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      scale_kind = ri_gen_params::SC_NORMAL;
      // count the named kind among the scales of channels with elements in their group
      for (int m = 0; m < l.out_c; m++)
        for (int gi = 0; gi < l.ngroups(); gi++)
          if (img.ch_in_grp(l, m, gi)) begin
            longint a = sc_rec_ext(l, m / 4, gi) + 2 * (m % 4);
            bit [15:0] s = {env.mem.rd(a + 1), env.mem.rd(a)};
            nall++;
            case (i)
              0: if (s[15] && s[14:0] != 0) n++;
              1: if (s[14:7] == 0 && s[6:0] != 0) n++;
              default: if (s[14:0] == 0) n++;
            endcase
          end
      // the generator may leave a kind out on a small layer: one folded scale of the
      // kind is then written into the external table before the load
      if (n == 0 && nall > 0) begin
        for (int m = 0; m < l.out_c && n == 0; m++)
          for (int gi = 0; gi < l.ngroups() && n == 0; gi++)
            if (img.ch_in_grp(l, m, gi)) begin
              byte unsigned b[] = new[2];
              bit [15:0] s = (i == 0) ? 16'hBF40 : (i == 1) ? 16'h0023 : 16'h8000;
              b = '{s[7:0], s[15:8]};
              ri_int4_img::patch(env, sc_rec_ext(l, m / 4, gi) + 2 * (m % 4), b);
              n++;
            end
      end
      ri_log::info($sformatf("int4 %s: %0d of %0d folded scales of the kind", what, n, nall));
      if (n == 0) ri_log::error($sformatf("int4 %s: no folded scale of the kind", what));
      run4(l, ri_gen_wmat::SP_RAND50, what);
    end
  endtask

  // RPOISON on one scale record: present, then absent.
  task part_poison();
    for (int ph = 0; ph < 2; ph++) begin
      ri_layer l;
      int gs = 32 << $urandom_range(2);
      bit dt = dt_of(ph);
      int pb = -1;
      int pg = -1;
      string what = (ph == 0) ? "poisoned scale record of a present block row" :
          "poisoned scale record of a block row without elements in the group";
      l = mk(MODE_MATMUL, 1, cp_for(1, gs, 3, 0), (CFG.NUM_LANES < 16) ? 12 : 24, gs, dt);
      hk_b = $urandom_range(l.br() - 1);
      hk_g = $urandom_range(1);
      hook_kind = (ph == 1) ? HK_ABSENT : HK_NONE;
      env.errs.clear();
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      hook_kind = HK_NONE;
      for (int b = 0; b < l.br() && pb < 0; b++)
        for (int gi = 0; gi < l.ngroups() && pb < 0; gi++) begin
          int c0;
          int c1;
          ri_int4_img::grp_cols(l, gi, c0, c1);
          if ((ph == 0) == img.has_tile(b, c0, c1) && (ph == 0 || (b == hk_b && gi == hk_g))) begin
            pb = b;
            pg = gi;
          end
        end
      if (pb < 0) begin
        ri_log::error($sformatf("int4 %s: no such record in the layer", what));
        continue;
      end
      env.errs.add_rd(sc_rec_ext(l, pb, pg), sc_rec_ext(l, pb, pg) + 7, AXI_RESP_OKAY, 1);
      ri_log::info($sformatf("int4 %s: RPOISON on the record of block row %0d group %0d (%010h)",
                             what, pb, pg, sc_rec_ext(l, pb, pg)));
      if (sc_rec_ext(l, pb, pg) % 8 != 0)
        ri_log::error("int4 poison: the external scale table is not 8-byte aligned");
      run4(l, ri_gen_wmat::SP_RAND50, what, (ph == 0) ? CPL_POISONED : CPL_OK);
      if (ph == 0) begin
        cpl_rec_t r;
        int lanes = 0;
        int pl = 0;
        void'(model_rec(l.tag, r));
        for (int p = 0; p < l.pixels(); p++)
          for (int m = 0; m < l.out_c; m++) begin
            longint a = l.out_base + (p / l.out_w) * l.out_row_pitch +
                        (p % l.out_w) * l.out_pix_pitch + m * l.eout();
            lanes++;
            if (env.model.spm_pois[a]) pl++;
          end
        ri_log::info($sformatf("int4 %s: %0d of %0d outputs poisoned in the model", what, pl,
                               lanes));
        if (pl == 0 || pl == lanes)
          ri_log::error($sformatf("int4 %s: %0d of %0d outputs poisoned (the record poisons %s",
                                  what, pl, lanes, "the four channels of one block row only)"));
      end
      env.errs.clear();
    end
  endtask

  // Back-to-back group ends on one entry.
  // One K-slice per group (G = 32 at Vision-inference, for both activation types) makes
  // consecutive weight jobs group ends; Sensor-hub always has two K-slices or more per
  // group (WIN_CH/4 = 4 tile columns), and the job between two group ends of the entry
  // issues a group of it (a marker group without tiles), so the case cannot occur there
  // (testplan, cg_gend back_to_back).
  task part_b2b();
    int seen = 0;
    if (CFG.NUM_LANES != 16) begin
      ri_log::error("int4 b2b runs on Vision-inference only");
      return;
    end
    for (int i = 0; i < 2; i++) begin
      ri_layer l;
      bit dt = dt_of(i);
      string what = $sformatf("group ends of one entry W4A%0d", dt ? 16 : 8);
      l = mk(MODE_MATMUL, 1, cp_for(1, 32, 6, 1), 4, 32, dt, 1);
      hook_kind = HK_B2B;
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      hook_kind = HK_NONE;
      run4(l, ri_gen_wmat::SP_RAND50, what);
      ri_log::info($sformatf("int4 %s: %0d pairs two cycles apart, closest %0d", what,
                             prb4.n_b2b, prb4.min_dist));
      seen += prb4.n_b2b;
    end
    if (seen == 0)
      ri_log::error({"int4 b2b: no two group ends of one entry two cycles apart (the closest ",
                     "distance the dataflow chapter allows); the case was not exercised"});
  endtask

  virtual task body();
    read_args();
    fork
      prb4.run();
    join_none
    case (part)
      "layers": part_layers();
      "odd":    part_odd();
      "sparse": part_sparse();
      "dw":     part_dw();
      "scale":  part_scale();
      "poison": part_poison();
      "b2b":    part_b2b();
      default:  ri_log::error({"int4: unknown +PART=", part});
    endcase
  endtask
endclass
