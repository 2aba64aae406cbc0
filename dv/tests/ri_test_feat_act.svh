// ri_test_feat_act: every activation of one output format in turn on small convolution
// layers: none, ReLU, clipped ReLU, and the table approximating sigmoid, tanh and GELU
// and a random table (whose breakpoints may be out of order). +OUT=int8|bf16 selects the
// output format, +DTYPE=int8|bf16 the operands; the scales bring the values before the
// activation to about +-GAIN (the tables cover -8..8).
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
      acts = (i < 3) ? kinds[i] : "pwl";
      pwls = (i < 3) ? "random" : kinds[i];
      run_layer(i);
      // every table must have used more than one segment for the test to mean anything
      if (i >= 3 && env.model.st_seg_hits.num() < 2)
        ri_log::error($sformatf("activation %s used %0d table segments", kinds[i],
                                env.model.st_seg_hits.num()));
    end
  endtask
endclass
