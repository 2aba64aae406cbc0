// ri_test_cov_pool: pool commands with kernels 4 to 7 (the descriptor allows 1..7; the
// pooling tests use 2 and 3) against the reference model: max 4x4 stride 2 padding 1,
// average 5x5 stride 1 padding 2, max 6x6 stride 2 padding 2, average 7x7 stride 1
// padding 3 and max 7x7 stride 2 without padding (padding positions read pad_value).
// +DTYPE=int8|bf16 selects the element type (output format equal).
class ri_test_cov_pool extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer g = new();
    string dts = "int8";
    int kinds[5][4] = '{
        '{POOL_MAX, 4, 2, 1},
        '{POOL_AVG, 5, 1, 2},
        '{POOL_MAX, 6, 2, 2},
        '{POOL_AVG, 7, 1, 3},
        '{POOL_MAX, 7, 2, 0}
    };
    void'($value$plusargs("DTYPE=%s", dts));
    g.max_hw = (CFG.NUM_LANES < 16) ? 9 : 13;
    g.max_c  = (CFG.NUM_LANES < 16) ? 12 : 40;
    foreach (kinds[i]) begin
      ri_layer l;
      int      dt = (dts == "bf16") ? DT_BF16 : DT_INT8;
      l        = g.make_pool(kinds[i][0], kinds[i][1], kinds[i][2], kinds[i][3], dt);
      spm_next = 0;
      l        = queue_feat(l, ri_gen_wmat::SP_DENSE);
      submit();
      sample_feat(l, -1);
      wait_done();
    end
  endtask
endclass
