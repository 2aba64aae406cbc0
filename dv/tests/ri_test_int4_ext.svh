// ri_test_int4_ext: band streaming (ext_io) of layers with INT4 weights (formats chapter,
// Band streaming and INT4 weights). Per layer, as ri_test_ext: both buffer pairs loaded
// with random bytes, the resident operands (INT4 weight image, binary32 parameter records,
// the scale table on its own 256-byte units, scales of both signs, the residual) loaded,
// the input tensor in external memory at any alignment, the command, DMA stores of both
// buffer pairs; the scoreboard checks the external output rows, the buffers and the
// record against the model, and each layer's model result is compared with a resident run
// of the same layer in a second model (check_model). The buffer pairs never overlap the
// scale table (the descriptor check 0x5C would reject the layer). Every layer has at
// least two bands and two weight groups or more (G the largest size below K, else 32),
// with INT8 or BF16 activations (+WT=a8|a16|mix); the group stream is watched by
// ri_int4_probe (no group of an entry in the cycle after its group end; group ends and
// INT4 groups seen). Plusargs of ri_test_ext (+MODE, +K, +SPARSITY=dense|rand50,
// +LAYERS, +BAND, +RES).
class ri_test_int4_ext extends ri_test_ext;
  string        wts = "mix";
  ri_int4_probe prb4;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("WT=%s", wts));
    prb4 = new(e);
    max_cycles = 3000000;
  endfunction

  // INT4 weights of layer l: stored elements random non-zero (-8..7), dense or half.
  function ri_wmat wmat4(ri_layer l, bit dense);
    ri_wmat w = new(l.out_c, l.kdim(), 0, 1);
    for (int m = 0; m < l.out_c; m++)
      for (int k = 0; k < l.kdim(); k++)
        if (ri_test_int4::legal(l, m, k) && (dense || $urandom_range(1)))
          w.set(m, k, ri_test_int4::nz4());
    return w;
  endfunction

  function ri_layer queue_ext4(ri_layer l, bit dense);
    ri_wmat       w;
    byte unsigned act[];
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned tbl[];
    byte unsigned res[];
    byte unsigned ibi[];
    byte unsigned obi[];
    byte unsigned guard[];
    int           tiles = 0;
    int           vbytes = 0;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    bit           dw = l.mode == MODE_DEPTHWISE;
    bit           bufs_first = $urandom_range(1);
    int           guard_a;
    int           sc_a;
    w = wmat4(l, dense);
    // binary32 records (an INT4 layer takes the meaning of BF16 operands)
    ri_gen_params::gen_fp(l.out_c, DT_BF16, l.out_fmt, feat_mag(l) / 8.0, par);
    if (l.residual_en && l.out_fmt == 0) ri_gen_params::gen_residual(par, l.out_c);
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    if (l.dtype == DT_BF16) fill_bf16(act, 0);
    ri_bbcsr::encode(w, dense, img, tiles, vbytes, dw ? l.cp() : 0);
    ri_gen_params::gen_scales(l, ri_gen_params::SC_NEG, 8 * $urandom_range(1), tbl);
    spm_next = 0;
    if (bufs_first) g.place_bufs(l, spm_next);
    l.wt_base = spm_alloc(img.size());
    spm_next = (spm_next + 255) / 256 * 256;
    sc_a = spm_alloc(tbl.size());
    l.scale_base = sc_a / 256;
    spm_next = (spm_next + 255) / 256 * 256;
    l.param_base = spm_alloc(par.size());
    if (l.residual_en) l.res_base = spm_alloc(out_n);
    if (!bufs_first) g.place_bufs(l, spm_next);
    guard_a = spm_alloc(4 * WBY);
    l.ext_in = ext_alloc(act_n + 256) + g.ext_in_off;
    env.put_ext(l.ext_in, act);
    feat_in_ext = l.ext_in;
    l.ext_out = ext_alloc(out_n + 256) + g.ext_out_off;
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    l.tag = tag_next++;
    last_act = act;
    ibi = new[512 * l.in_buf_size];
    foreach (ibi[i]) ibi[i] = 8'($urandom);
    obi = new[512 * l.out_buf_size];
    foreach (obi[i]) obi[i] = 8'($urandom);
    if (l.out_fmt) fill_bf16(obi, 0);
    load_exact(int'(l.ib(0)), ibi);
    load_exact(int'(l.ob(0)), obi);
    load_blob(l.wt_base, img);
    feat_wt_ext = last_blob_ext;
    load_blob(sc_a, tbl);
    feat_sc_ext = last_blob_ext;
    load_blob(l.param_base, par);
    if (l.residual_en) begin
      res = new[out_n];
      foreach (res[i]) res[i] = 8'($urandom);
      if (l.out_fmt) fill_bf16(res, 0);
      load_blob(l.res_base, res);
    end
    guard = new[4 * WBY];
    load_blob(guard_a, guard);
    add(l.to_bits());
    store_exact(int'(l.ib(0)), 512 * l.in_buf_size);
    store_exact(int'(l.ob(0)), 512 * l.out_buf_size);
    ri_log::info($sformatf("int4 ext layer %s G=%0d NG=%0d table %05h pitch %0d", l.sprint(),
                           l.gsize(), l.ngroups(), sc_a, l.scale_pitch));
    return l;
  endfunction

  virtual task body();
    read_ext_args();
    if (g.min_bands < 2) g.min_bands = 2;
    g.fix_act = -1;
    fork
      prb4.run();
    join_none
    for (int i = 0; i < nlayers; i++) begin
      ri_layer l;
      longint  b0[4];
      longint  b1[4];
      bit      dense = (sps == "dense");
      int      gsel = 0;
      g.dtype = (wts == "a16") ? DT_BF16 : (wts == "mix") ? (i % 2) : DT_INT8;
      g.out_fmt = $urandom_range(1);
      draw_ext(l);
      for (int s = 3; s >= 0; s--)
        if ((32 << s) < l.kdim()) begin
          gsel = s;
          break;
        end
      l.wt_int4 = 1;
      l.wt_gsel = gsel;
      l = queue_ext4(l, dense);
      env.errs.clear();
      read_bars(b0);
      prb4.clear();
      prb4.on = 1;
      submit();
      sample_feat(l, dense ? int'(ri_gen_wmat::SP_DENSE) : int'(ri_gen_wmat::SP_RAND50));
      if (!l.check(l.to_bits(), CFG.SPM_BYTES))
        ri_log::error($sformatf("int4 ext: the model rejects the layer (check %02h)",
                                l.dchk_code));
      check_model(l, last_act);
      wait_done();
      prb4.on = 0;
      read_bars(b1);
      bar_advance(b0, b1);
      env.cov.sample_band(l, bar_delta);
      ri_log::info($sformatf({"int4 ext layer %0d: %0d bands, %0d groups (%0d INT4), %0d ",
                              "group ends (%0d null)"}, i, l.n_bands(), prb4.n_grp, prb4.n_int4,
                             prb4.n_gend, prb4.n_gend_null));
      if (l.n_bands() < 2) ri_log::error("int4 ext: a layer of one band");
      if (prb4.n_int4 == 0 || prb4.n_gend == 0)
        ri_log::error("int4 ext: no INT4 group or no group end on the group stream");
    end
  endtask
endclass
