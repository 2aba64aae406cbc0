// ri_test_cov_fp32_race: the race "back-to-back FP32 updates to one accumulator across a
// run of absent tiles" of ri_test_bf16_race (same layers, checks and probe), with the
// trial sampled into the race coverage (cg_race, fp32_raw, offset 2: the two quad sums of
// one accumulator two cycles apart) when the probe confirmed it: at least one such pair
// and none in consecutive cycles.
class ri_test_cov_fp32_race extends ri_test_bf16_race;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    super.body();
    if (n_dist2 > 0 && n_dist1 == 0) env.ecov.sample_race(ri_err_cov::RACE_FP32_RAW, 2);
  endtask
endclass
