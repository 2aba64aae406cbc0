// ri_test_feat_poison: poison in each input of the feature paths reaches exactly the
// output sub-words the reference model predicts (the scoreboard compares WPOISON of every
// stored lane and the records' poison counts). RPOISON on one 64-bit lane of the
// external copy of: the input tensor of a BF16 convolution (accumulator path), the
// residual tensor of an INT8-output layer, the input of an average pool, and one entry
// of an activation table. +DTYPE=int8|bf16 sets the operand type of the convolution and
// the pool. The test checks that each compute record is POISONED with a poison count
// above zero (and, except for the table, below the number of output lanes).
class ri_test_feat_poison extends ri_test_feat_layer;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function int out_lanes(ri_layer l);
    bit lanes[longint];
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c * l.eout(); m++)
        lanes[(l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) * l.out_pix_pitch +
               m) >> 3] = 1;
    return lanes.num();
  endfunction

  task check_record(ri_layer l, string what, bit all_ok);
    bit found = 0;
    foreach (env.model.exp_cpl[i]) begin
      cpl_rec_t r = env.model.exp_cpl[i].rec;
      if (r.tag != 16'(l.tag) || r.status == CPL_ABORTED) continue;
      found = 1;
      if (r.status != CPL_POISONED || r.poison_count == 0)
        ri_log::error($sformatf("poison %s: the model expects no poisoned output", what));
      else if (!all_ok && r.poison_count >= out_lanes(l))
        ri_log::error($sformatf("poison %s: every output lane poisoned (%0d)", what,
                                r.poison_count));
      else
        ri_log::info($sformatf("poison %s: %0d of %0d output lanes poisoned", what,
                               r.poison_count, out_lanes(l)));
    end
    if (!found) ri_log::error($sformatf("poison %s: no record of the command", what));
  endtask

  // Poisons the external lane holding byte off of the blob at ext.
  function void poison_lane(longint ext, int off);
    longint a = (ext + off) & ~longint'(7);
    env.errs.add_rd(a, a + 7, AXI_RESP_OKAY, 1);
    ri_log::info($sformatf("RPOISON on external lane %010h", a));
  endfunction

  task phase(string what);
    ri_layer l;
    int      dt = g.dtype;
    spm_next = 0;
    env.errs.clear();
    g.residual = 0;
    g.out_fmt = dt;
    g.fix_act = ACT_NONE;
    g.fix_mode = MODE_CONV;
    // stride 1, dilation 1: every input pixel is read by some output
    g.fix_stride = 1;
    g.fix_dil = 1;
    case (what)
      "acc": begin
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50);
        poison_lane(feat_in_ext, $urandom_range(l.in_h - 1) * l.in_row_pitch +
                    $urandom_range(l.in_w - 1) * l.in_pix_pitch);
      end
      "res": begin
        g.residual = 1;
        g.out_fmt = 0;
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50);
        poison_lane(feat_res_ext, $urandom_range(l.out_h - 1) * l.out_row_pitch +
                    $urandom_range(l.out_w - 1) * l.out_pix_pitch);
      end
      "pool": begin
        do l = g.make_pool(POOL_AVG, 3, 2, 1, dt); while (l.pixels() * l.out_c < min_outputs);
        l = queue_feat(l, ri_gen_wmat::SP_DENSE);
        poison_lane(feat_in_ext, $urandom_range(l.in_h - 1) * l.in_row_pitch +
                    $urandom_range(l.in_w - 1) * l.in_pix_pitch);
      end
      default: begin
        g.fix_act = ACT_PWL;
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_TANH);
        poison_lane(feat_tbl_ext, 8 * $urandom_range(63));
      end
    endcase
    submit();
    sample_feat(l, -1, ri_gen_params::PWL_TANH);
    wait_done();
    check_record(l, what, what == "table");
    env.errs.clear();
  endtask

  virtual task body();
    read_args();
    g.max_hw = 6;
    g.max_c = (CFG.NUM_LANES < 16) ? 12 : 24;
    g.max_m = (CFG.NUM_LANES < 16) ? 8 : 16;
    min_outputs = 64;
    phase("acc");
    phase("res");
    phase("pool");
    phase("table");
  endtask
endclass
