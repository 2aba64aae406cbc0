// ri_test_feat_act: every activation of one output format in turn on small convolution
// layers: none, ReLU, clipped ReLU, and the table approximating sigmoid, tanh and GELU
// and a random table (whose breakpoints may be out of order). +OUT=int8|bf16 selects the
// output format, +DTYPE=int8|bf16 the operands; the scales bring the values before the
// activation to about +-GAIN (the tables cover -8..8). The table layers are 1x1 or 3x3
// convolutions without dilation (unless plusargs pin them) with dense or 50 % random
// weights and no padding, so that every output has its own sum of products and the
// values before the activation spread over the table (a Sensor-hub layer with padding on
// a 1x1 kernel and a one-tile weight image, and a depthwise 1x1 layer of one sparse tile,
// had all their outputs in one segment). A table layer whose outputs used fewer than two
// segments fails. BF16 output: every third channel of the clipped ReLU layer gets
// subnormal clip bounds and every table one subnormal breakpoint (the numerics chapter
// reads a subnormal bound or breakpoint as zero of its sign; the model flushes them).
class ri_test_feat_act extends ri_test_feat_layer;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // run_layer() with subnormal bounds and breakpoints written into the parameter image
  // in external memory before the doorbell.
  task run_act_layer(int i);
    ri_layer                  l;
    ri_gen_wmat::sparsity_e   sp;
    ri_gen_params::pwl_kind_e pk;
    sp = (sps == "mix") ? ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1)) :
        ri_gen_wmat::from_name(sps);
    pk = ri_gen_params::pwl_from_name(pwls);
    g.fix_act = act_code(acts);
    draw(l);
    spm_next = 0;
    l = queue_feat(l, sp, special, pk);
    subnormal_params(l);
    submit();
    sample_feat(l, int'(sp), int'(pk));
    ri_log::info($sformatf("model: %0d tiles, %0d groups, %0d table segments", env.model.st_tiles,
                           env.model.st_groups, env.model.st_seg_hits.num()));
    wait_done();
  endtask

  // The values are a function of the layer's tag and channel, not drawn, so the layer
  // draws of the test are those it makes without them.
  function void subnormal_params(ri_layer l);
    byte unsigned b[];
    int           h = l.tag * 37;
    if (l.out_fmt == 0) return;
    b = new[2];
    if (l.act == ACT_CLIP)
      for (int c = 0; c < l.out_c; c += 3) begin
        bit [15:0] lo = {1'b1, 8'h00, 7'(1 + (h + 11 * c) % 127)};
        bit [15:0] hi = {1'((h + c) % 2), 8'h00, 7'(1 + (h + 29 * c) % 127)};
        b[0] = lo[7:0];
        b[1] = lo[15:8];
        env.put_ext(feat_par_ext + 16 * c + 8, b);
        b[0] = hi[7:0];
        b[1] = hi[15:8];
        env.put_ext(feat_par_ext + 16 * c + 10, b);
      end
    if (l.act == ACT_PWL) begin
      int j = 1 + h % 63;
      bit [15:0] bp = {1'(h % 2), 8'h00, 7'(1 + h % 127)};
      b[0] = bp[7:0];
      b[1] = bp[15:8];
      env.put_ext(feat_par_ext + 16 * l.out_c + 8 * j, b);
      ri_log::info($sformatf("breakpoint %0d set to the subnormal %04h", j, bp));
    end
  endfunction

  virtual task body();
    string kinds[7] = '{"none", "relu", "clip", "sigmoid", "tanh", "gelu", "random"};
    read_args();
    if (feat_gain == 1.0) feat_gain = 4.0;
    g.max_hw = (CFG.NUM_LANES < 16) ? 5 : 6;
    g.max_c = (CFG.NUM_LANES < 16) ? 12 : 24;
    g.max_m = (CFG.NUM_LANES < 16) ? 8 : 16;
    min_outputs = 48;
    foreach (kinds[i]) begin
      int pad_keep = g.fix_pad;
      int mode_keep = g.fix_mode;
      int k_keep = g.fix_k;
      int dil_keep = g.fix_dil;
      string sps_keep = sps;
      acts = (i < 3) ? kinds[i] : "pwl";
      pwls = (i < 3) ? "random" : kinds[i];
      if (i >= 3) begin
        g.fix_pad = 0;
        if (g.fix_mode < 0) g.fix_mode = MODE_CONV;
        if (g.fix_k < 0) g.fix_k = ($urandom_range(1) != 0) ? 3 : 1;
        if (g.fix_dil < 0) g.fix_dil = 1;
        sps = ($urandom_range(1) != 0) ? "dense" : "rand50";
      end
      run_act_layer(i);
      g.fix_pad = pad_keep;
      g.fix_mode = mode_keep;
      g.fix_k = k_keep;
      g.fix_dil = dil_keep;
      sps = sps_keep;
      // every table must have used more than one segment for the test to mean anything
      if (i >= 3 && env.model.st_seg_hits.num() < 2)
        ri_log::error($sformatf("activation %s used %0d table segments", kinds[i],
                                env.model.st_seg_hits.num()));
    end
  endtask
endclass
