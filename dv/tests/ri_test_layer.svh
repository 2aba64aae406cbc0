// ri_test_layer: compute layers end to end: DMA loads of activations, weights and
// parameters, the compute command, the DMA store, the completion records and the
// interrupt. Plusargs pin the layer: +MODE=0|1|2 (matrix multiply, convolution,
// depthwise), +K=<kernel>, +STRIDE=, +DIL=, +PAD=, +SPARSITY=<name>|mix, +LAYERS=<n>;
// everything not pinned is constrained-random.
class ri_test_layer extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer g = new();
    string       sps = "mix";
    int          nlayers = 2;
    void'($value$plusargs("MODE=%d", g.fix_mode));
    void'($value$plusargs("K=%d", g.fix_k));
    void'($value$plusargs("STRIDE=%d", g.fix_stride));
    void'($value$plusargs("DIL=%d", g.fix_dil));
    void'($value$plusargs("PAD=%d", g.fix_pad));
    void'($value$plusargs("SPARSITY=%s", sps));
    void'($value$plusargs("LAYERS=%d", nlayers));
    if (CFG.NUM_LANES < 16) begin
      g.max_hw   = 7;
      g.max_c    = 24;
      g.max_m    = 14;
      g.max_macs = 60000;
    end
    for (int i = 0; i < nlayers; i++) begin
      ri_layer                l;
      ri_gen_wmat::sparsity_e sp;
      sp = (sps == "mix") ? ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1)) :
          ri_gen_wmat::from_name(sps);
      void'(g.draw(l));
      spm_next = 0;
      l        = queue_layer(l, sp);
      submit();
      sample_layer(l, sp);
      ri_log::info($sformatf(
                   "model: %0d tiles, %0d non-zeros, %0d groups (%0d split tiles), nz_macs %0d",
                   env.model.st_tiles,
                   env.model.st_nnz,
                   env.model.st_groups,
                   env.model.st_split,
                   env.model.last_nz_macs
                   ));
      wait_done();
    end
  endtask
endclass
