// ri_test_feat_layer: compute layers of every operand type, output format, activation and
// residual end to end (DMA loads, the command, the DMA store, records), expected values
// from the reference model. Plusargs: +DTYPE=int8|bf16, +OUT=int8|bf16, +ACT=none|relu|
// clip|pwl|rand, +PWL=sigmoid|tanh|gelu|random, +RES=0|1, +SPECIAL=<percent of BF16
// operands drawn from the special classes>, +CANCEL=1 (weight pairs w, w against
// activations x, -x: products cancel to zero inside each quad), +GAIN=<output scale>,
// and the shape knobs of ri_test_layer (+MODE, +K, +STRIDE, +DIL, +PAD, +SPARSITY,
// +LAYERS, +MAXHW, +MAXC, +MAXM).
class ri_test_feat_layer extends ri_test_base;
  ri_gen_layer g;
  string       sps = "mix";
  string       acts = "rand";
  string       pwls = "random";
  int          special = 0;
  bit          cancel = 0;
  int          nlayers = 1;
  int          min_outputs = 0;  // redraw shapes with fewer output elements

  function new(ri_env e, string n);
    super.new(e, n);
    g = new();
  endfunction

  static function int act_code(string s);
    case (s)
      "none":  return ACT_NONE;
      "relu":  return ACT_RELU;
      "clip":  return ACT_CLIP;
      "pwl":   return ACT_PWL;
      default: return -1;
    endcase
  endfunction

  function void read_args();
    string dts = "int8";
    string outs = "";
    int    res = 0;
    int    gain_pct = 100;
    void'($value$plusargs("MODE=%d", g.fix_mode));
    void'($value$plusargs("K=%d", g.fix_k));
    void'($value$plusargs("STRIDE=%d", g.fix_stride));
    void'($value$plusargs("DIL=%d", g.fix_dil));
    void'($value$plusargs("PAD=%d", g.fix_pad));
    void'($value$plusargs("SPARSITY=%s", sps));
    void'($value$plusargs("LAYERS=%d", nlayers));
    void'($value$plusargs("DTYPE=%s", dts));
    void'($value$plusargs("OUT=%s", outs));
    void'($value$plusargs("ACT=%s", acts));
    void'($value$plusargs("PWL=%s", pwls));
    void'($value$plusargs("RES=%d", res));
    void'($value$plusargs("SPECIAL=%d", special));
    void'($value$plusargs("CANCEL=%d", cancel));
    void'($value$plusargs("GAIN=%d", gain_pct));
    g.dtype = (dts == "bf16") ? DT_BF16 : DT_INT8;
    g.out_fmt = (outs == "") ? g.dtype : (outs == "bf16");
    g.residual = res;
    feat_gain = gain_pct / 100.0;
    g.max_hw = (CFG.NUM_LANES < 16) ? 6 : 8;
    g.max_c = (CFG.NUM_LANES < 16) ? 20 : 40;
    g.max_m = (CFG.NUM_LANES < 16) ? 12 : 24;
    g.max_macs = (CFG.NUM_LANES < 16) ? 30000 : 120000;
    void'($value$plusargs("MAXHW=%d", g.max_hw));
    void'($value$plusargs("MAXC=%d", g.max_c));
    void'($value$plusargs("MAXM=%d", g.max_m));
  endfunction

  // Cancellation: within every tile row, positions 2j and 2j+1 get the same weight and
  // every pixel's channels 2j, 2j+1 (of each tap) opposite activations, so each pair of
  // products sums to an exact zero.
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    if (!cancel || l.dtype != DT_BF16 || l.is_pool()) return;
    for (int r = 0; r < w.m; r++)
      for (int k = 0; k + 1 < w.k; k += 2)
        if (w.nz(r, k) && w.nz(r, k + 1)) w.set16(r, k + 1, w.get16(r, k));
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int c = 0; c + 1 < l.in_c; c += 2) begin
          int a = y * l.in_row_pitch + x * l.in_pix_pitch + 2 * c;
          act[a + 2] = act[a];
          act[a + 3] = act[a + 1] ^ 8'h80;
        end
  endfunction

  // Draws a shape with at least min_outputs output elements.
  function void draw(output ri_layer l);
    for (int t = 0; t < 50; t++) begin
      void'(g.draw(l));
      if (l.pixels() * l.out_c >= min_outputs) return;
    end
    ri_log::error($sformatf("no layer shape with %0d outputs drawn", min_outputs));
  endfunction

  // One layer: draws the shape, queues it with its operands and runs it.
  task run_layer(int i);
    ri_layer                  l;
    ri_gen_wmat::sparsity_e   sp;
    ri_gen_params::pwl_kind_e pk;
    sp = (sps == "mix") ? ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1)) :
        ri_gen_wmat::from_name(sps);
    pk = (pwls == "mix") ? ri_gen_params::pwl_kind_e'(i % ri_gen_params::PWL_NUM) :
        ri_gen_params::pwl_from_name(pwls);
    g.fix_act = act_code(acts);
    draw(l);
    spm_next = 0;
    l = queue_feat(l, sp, special, pk);
    submit();
    sample_feat(l, int'(sp), int'(pk));
    ri_log::info($sformatf(
                 {"model: %0d tiles, %0d groups (%0d pairs, %0d spaced), nz_macs %0d, ",
                  "%0d NaN outputs, %0d table segments"},
                 env.model.st_tiles, env.model.st_groups, env.model.st_bf_pairs,
                 env.model.st_bf_adj, env.model.last_nz_macs, env.model.st_nan_out,
                 env.model.st_seg_hits.num()));
    wait_done();
  endtask

  virtual task body();
    read_args();
    for (int i = 0; i < nlayers; i++) run_layer(i);
  endtask
endclass
