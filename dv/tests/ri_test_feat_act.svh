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
// segments fails.
class ri_test_feat_act extends ri_test_feat_layer;
  function new(ri_env e, string n);
    super.new(e, n);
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
      run_layer(i);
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
