// ri_test_feat_pool: pool commands end to end against the reference model: max 3x3
// stride 2 with padding, max 2x2 stride 2, average 3x3 stride 2 with padding (padding
// positions read pad_value), average 2x2 stride 1 with padding, and global average over
// the whole plane. +DTYPE=int8|bf16 selects the element type (output format equal);
// +SPECIAL=<percent> draws BF16 elements from the special classes; activations random.
// +STALL runs the scrubber every cycle with STARVE_LIMIT 0 (round-robin in every bank), so
// the pooling reader's requests wait; the test fails unless some of them waited.
class ri_test_feat_pool extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer g = new();
    string       dts = "int8";
    int          special = 0;
    bit          stall;
    int          kinds[5][4] = '{
        '{POOL_MAX, 3, 2, 1},
        '{POOL_MAX, 2, 2, 0},
        '{POOL_AVG, 3, 2, 1},
        '{POOL_AVG, 2, 1, 1},
        '{POOL_GAVG, 1, 1, 0}
    };
    void'($value$plusargs("DTYPE=%s", dts));
    void'($value$plusargs("SPECIAL=%d", special));
    stall = $test$plusargs("STALL");
    if (stall) begin
      env.apb.wr(REG_STARVE_LIMIT, 0);
      env.apb.wr(REG_SCRUB_INTV, 1);
      env.apb.wr(REG_SCRUB_CTRL, 1);
      env.prb.clear();
    end
    g.max_hw = (CFG.NUM_LANES < 16) ? 7 : 11;
    g.max_c = (CFG.NUM_LANES < 16) ? 12 : 40;
    foreach (kinds[i]) begin
      ri_layer l;
      int      dt = (dts == "bf16") ? DT_BF16 : DT_INT8;
      l = g.make_pool(kinds[i][0], kinds[i][1], kinds[i][2], kinds[i][3], dt);
      spm_next = 0;
      l = queue_feat(l, ri_gen_wmat::SP_DENSE, special);
      submit();
      sample_feat(l, -1);
      wait_done();
    end
    if (stall) begin
      env.apb.wr(REG_SCRUB_CTRL, 0);
      if (env.prb.n_vpp_rd_wait == 0)
        ri_log::error("feat_pool: no post-processor read waited with the scrubber running");
      else
        ri_log::info($sformatf("feat_pool: %0d post-processor read wait cycles",
                               env.prb.n_vpp_rd_wait));
    end
  endtask
endclass
