// Factory of the feature tests (BF16, output formats, activation table, pooling,
// residual, band streaming, pooling throughput, command overlap): maps a +TEST name to
// its class, or null when the name is not one of them.
`include "ri_test_feat_layer.svh"
`include "ri_test_feat_act.svh"
`include "ri_test_feat_pool.svh"
`include "ri_test_feat_poison.svh"
`include "ri_test_bf16_race.svh"
`include "ri_test_perf_bf16.svh"
`include "ri_test_ext.svh"
`include "ri_test_ext_desc.svh"
`include "ri_test_ext_perf.svh"
`include "ri_test_ext_dma.svh"
`include "ri_test_ext_model.svh"
`include "ri_test_perf_pool.svh"
`include "ri_test_overlap.svh"
`include "ri_test_wt_reload.svh"

function automatic ri_test_base make_feat_test(string name, ri_env e);
  ri_test_feat_layer  t_layer;
  ri_test_feat_act    t_act;
  ri_test_feat_pool   t_pool;
  ri_test_feat_poison t_poison;
  ri_test_bf16_race   t_race;
  ri_test_perf_bf16   t_perf;
  ri_test_ext         t_ext;
  ri_test_ext_desc    t_ext_desc;
  ri_test_ext_perf    t_ext_perf;
  ri_test_ext_dma     t_ext_dma;
  ri_test_ext_model   t_ext_model;
  ri_test_perf_pool   t_perf_pool;
  ri_test_overlap     t_overlap;
  ri_test_wt_reload   t_wt_reload;
  case (name)
    "perf_pool": begin
      t_perf_pool = new(e, name);
      return t_perf_pool;
    end
    "overlap": begin
      t_overlap = new(e, name);
      return t_overlap;
    end
    "wt_reload": begin
      t_wt_reload = new(e, name);
      return t_wt_reload;
    end
    "feat_layer": begin
      t_layer = new(e, name);
      return t_layer;
    end
    "feat_act": begin
      t_act = new(e, name);
      return t_act;
    end
    "feat_pool": begin
      t_pool = new(e, name);
      return t_pool;
    end
    "feat_poison": begin
      t_poison = new(e, name);
      return t_poison;
    end
    "bf16_race": begin
      t_race = new(e, name);
      return t_race;
    end
    "perf_bf16": begin
      t_perf = new(e, name);
      return t_perf;
    end
    "ext": begin
      t_ext = new(e, name);
      return t_ext;
    end
    "ext_desc": begin
      t_ext_desc = new(e, name);
      return t_ext_desc;
    end
    "perf_ext": begin
      t_ext_perf = new(e, name);
      return t_ext_perf;
    end
    "ext_dma": begin
      t_ext_dma = new(e, name);
      return t_ext_dma;
    end
    "ext_model": begin
      t_ext_model = new(e, name);
      return t_ext_model;
    end
    default: return null;
  endcase
endfunction
