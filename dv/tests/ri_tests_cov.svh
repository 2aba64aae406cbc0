// Factory of the tests that close test-plan coverage: ERR_POLICY bits alone (RPOISON,
// SPM_UE, ACC_UE), pool kernels 4 to 7, the FP32 update race sampled into cg_race, and the
// command overlap's abort paths. Maps a +TEST name to its class, or null when the name is
// not one of them. The test classes are included here, inside ri_tests_pkg, after the
// feature and error-path factories whose classes they extend.
`include "ri_test_cov_policy.svh"
`include "ri_test_cov_pool.svh"
`include "ri_test_cov_fp32_race.svh"
`include "ri_test_cov_ovl.svh"

function automatic ri_test_base make_cov_test(string name, ri_env e);
  ri_test_cov_policy    t_policy;
  ri_test_cov_pool      t_pool;
  ri_test_cov_fp32_race t_race;
  ri_test_cov_ovl       t_ovl;
  case (name)
    "cov_policy": begin
      t_policy = new(e, name);
      return t_policy;
    end
    "cov_pool": begin
      t_pool = new(e, name);
      return t_pool;
    end
    "cov_fp32_race": begin
      t_race = new(e, name);
      return t_race;
    end
    "cov_ovl": begin
      t_ovl = new(e, name);
      return t_ovl;
    end
    default: return null;
  endcase
endfunction
