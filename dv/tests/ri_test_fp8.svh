// ri_test_fp8: compute layers with FP8 operands or FP8 outputs end to end (formats chapter,
// FP8 layers; numerics chapter, FP8): DMA loads, the command, the DMA store and the record,
// expected values from the reference model. Plusargs: those of ri_test_feat_layer (+MODE,
// +K, +STRIDE, +DIL, +PAD, +SPARSITY, +LAYERS, +ACT, +PWL, +RES, +SPECIAL, +GAIN, +MAXHW,
// +MAXC, +MAXM) and +DTYPE=fp8|int8|bf16|int4 (operands: FP8, INT8, BF16 or INT4 weights
// with INT8 activations), +PAIR=e4e4|e4e5|e5e4|e5e5|all|rand (activation and weight
// formats; all: layer i takes pair i mod 4), +OUT=int8|bf16|e4m3|e5m2s|e5m2i|fp8|rand
// (fp8: E4M3, E5M2 saturating, E5M2 infinity in turn; rand: any of the five),
// +CANCEL=1 (every pair of tile positions 2j, 2j+1 holds one weight value against
// activations x, -x: each pair of products cancels to zero inside its quad). The test fails
// when the layers miss a class it is meant to reach: +NEED=sat (an output at the largest
// finite value or infinity), +NEED=zero (accumulators of +-0 from cancellation), +NEED=nan
// (a NaN output), +NEED=sub (an FP8 subnormal operand).
class ri_test_fp8 extends ri_test_feat_layer;
  string pairs = "all";
  string outs8 = "";
  string dts8 = "fp8";
  string need = "";
  int    n_sat;
  int    n_zero;
  int    n_nan;
  int    n_sub;

  function new(ri_env e, string n);
    super.new(e, n);
    max_cycles = 3000000;
  endfunction

  function void read_fp8_args();
    read_args();
    void'($value$plusargs("PAIR=%s", pairs));
    void'($value$plusargs("OUT=%s", outs8));
    void'($value$plusargs("DTYPE=%s", dts8));
    void'($value$plusargs("NEED=%s", need));
    g.dtype = (dts8 == "bf16") ? DT_BF16 : DT_INT8;
    g.fp8 = (dts8 == "fp8");
    g.wt_int4 = (dts8 == "int4");
    if (g.fp8 && !$test$plusargs("LAYERS=") && pairs == "all") nlayers = 4;
  endfunction

  // Operand formats of layer i: bit 0 activations, bit 1 weights (1 E5M2).
  function int pair_of(int i);
    case (pairs)
      "e4e4": return 0;
      "e5e4": return 1;
      "e4e5": return 2;
      "e5e5": return 3;
      "all": return i % 4;
      default: return $urandom_range(3);
    endcase
  endfunction

  // Output of layer i: 0 INT8, 1 BF16, 2 E4M3, 3 E5M2 saturating, 4 E5M2 infinity.
  function int out_of(int i);
    case (outs8)
      "int8": return 0;
      "bf16": return 1;
      "e4m3": return 2;
      "e5m2s": return 3;
      "e5m2i": return 4;
      "fp8": return 2 + i % 3;
      "rand": return $urandom_range(4);
      default: return g.fp8 ? 2 + i % 3 : 2;
    endcase
  endfunction

  // Cancellation (FP8): positions 2j, 2j+1 of a tile row get the same weight and every
  // pixel's channels 2j, 2j+1 opposite activations.
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    if (!cancel || !l.fp8) return;
    for (int r = 0; r < w.m; r++)
      for (int k = 0; k + 1 < w.k; k += 2)
        if (w.nz(r, k) && w.nz(r, k + 1)) w.set(r, k + 1, w.get(r, k));
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int c = 0; c + 1 < l.in_c; c += 2) begin
          int a = y * l.in_row_pitch + x * l.in_pix_pitch + c;
          act[a + 1] = act[a] ^ 8'h80;
        end
  endfunction

  function void set_formats(int i);
    int p = pair_of(i);
    int o = out_of(i);
    g.act_e5m2 = p[0];
    g.wt_e5m2 = p[1];
    g.out_fmt = (o == 1);
    g.out_fp8 = (o >= 2);
    g.out_e5m2 = (o >= 3);
    g.e5m2_inf = (o == 4);
  endfunction

  // Tallies of the classes the model met in the last layer.
  function void tally(ri_layer l);
    ri_ref_model m = env.model;
    if (l.out_fp8) begin
      for (int f = 0; f < 2; f++) begin
        if (m.st_f8_out.exists(8 * f + ri_fp8::FC_MAX) ||
            m.st_f8_out.exists(8 * f + ri_fp8::FC_INF))
          n_sat++;
        if (m.st_f8_out.exists(8 * f + ri_fp8::FC_NAN)) n_nan++;
      end
    end else if (m.st_q_sat > 0) n_sat++;
    if (m.st_acc_zero > 0) n_zero++;
    for (int k = 0; k < 4; k++) if (m.st_f8_in.exists(8 * k + ri_fp8::FC_SUB)) n_sub++;
    ri_log::info($sformatf({"model: %0d tiles, %0d groups, %0d same-row neighbours, ",
                            "nz_macs %0d, outputs %0d (%0d saturated, %0d zero, %0d zero sums), ",
                            "%0d operand classes, %0d output classes"},
                           m.st_tiles, m.st_groups, m.st_f8_adj, m.last_nz_macs, m.st_q_n,
                           m.st_q_sat, m.st_q_zero, m.st_acc_zero, m.st_f8_in.num(),
                           m.st_f8_out.num()));
  endfunction

  virtual task body();
    read_fp8_args();
    for (int i = 0; i < nlayers; i++) begin
      set_formats(i);
      run_layer(i);
      tally(env.model.last_layer);
    end
    ri_log::info($sformatf("layers with saturated outputs %0d, zero outputs %0d, NaN %0d, %s",
                           n_sat, n_zero, n_nan,
                           $sformatf("FP8 subnormal operands %0d", n_sub)));
    if (need == "sat" && n_sat == 0) ri_log::error("no output overflowed (test error)");
    if (need == "zero" && n_zero == 0) ri_log::error("no output cancelled to zero (test error)");
    if (need == "nan" && n_nan == 0) ri_log::error("no NaN output (test error)");
    if (need == "sub" && n_sub == 0) ri_log::error("no FP8 subnormal operand (test error)");
  endtask
endclass
