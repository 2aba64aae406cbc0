// ri_tests_pkg: top-level tests of Rialto-NPU. make_test() maps the +TEST name to a test
// class (a plain case statement, then the feature and error-path factories); tests.list
// gives each registered run its plusargs.
package ri_tests_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_reg_pkg::*;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;

  `include "ri_test_base.svh"
  `include "ri_test_dma.svh"
  `include "ri_test_layer.svh"
  `include "ri_test_reset.svh"
  `include "ri_test_perf.svh"
  `include "ri_test_desc_err.svh"
  `include "ri_test_rd_err.svh"
  `include "ri_test_scrub_ue.svh"
  // Feature tests (data types, output paths, pooling) and error-path tests, each with
  // its own factory function returning null for a name it does not know.
  `include "ri_tests_feat.svh"
  `include "ri_tests_err.svh"
  `include "ri_tests_rand.svh"
  `include "ri_tests_spmerr.svh"
  `include "ri_tests_ovl.svh"
  `include "ri_tests_cov.svh"
  `include "ri_tests_int4.svh"
  `include "ri_tests_apb.svh"
  `include "ri_tests_wpois.svh"
  `include "ri_tests_fp8.svh"

  function automatic ri_test_base make_test(string name, ri_env e);
    ri_test_dma      t_dma;
    ri_test_layer    t_layer;
    ri_test_reset    t_reset;
    ri_test_perf     t_perf;
    ri_test_desc_err t_desc;
    ri_test_rd_err   t_rd_err;
    ri_test_scrub_ue t_scrub_ue;
    case (name)
      "dma": begin
        t_dma = new(e, name);
        return t_dma;
      end
      "layer": begin
        t_layer = new(e, name);
        return t_layer;
      end
      "reset": begin
        t_reset = new(e, name);
        return t_reset;
      end
      "perf": begin
        t_perf = new(e, name);
        return t_perf;
      end
      "desc_err": begin
        t_desc = new(e, name);
        return t_desc;
      end
      "rd_err": begin
        t_rd_err = new(e, name);
        return t_rd_err;
      end
      "scrub_ue": begin
        t_scrub_ue = new(e, name);
        return t_scrub_ue;
      end
      default: begin
        ri_test_base t = make_feat_test(name, e);
        if (t == null) t = make_err_test(name, e);
        if (t == null) t = make_rand_test(name, e);
        if (t == null) t = make_spmerr_test(name, e);
        if (t == null) t = make_ovl_test(name, e);
        if (t == null) t = make_cov_test(name, e);
        if (t == null) t = make_int4_test(name, e);
        if (t == null) t = make_apb_test(name, e);
        if (t == null) t = make_wpois_test(name, e);
        if (t == null) t = make_fp8_test(name, e);
        return t;
      end
    endcase
  endfunction
endpackage
