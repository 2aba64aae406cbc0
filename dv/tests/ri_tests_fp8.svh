// Factory of the FP8 tests (layers of every operand-format pair and output format,
// special values, FP8 outputs of INT8, BF16 and INT4-weight layers, the FP32 update race
// with FP8 groups, band streaming, descriptor checks, throughput):
// maps a +TEST name to its class, or null when the name is not one of them.
`include "ri_test_fp8.svh"
`include "ri_test_fp8_race.svh"
`include "ri_test_fp8_ext.svh"
`include "ri_test_fp8_desc.svh"
`include "ri_test_perf_fp8.svh"

function automatic ri_test_base make_fp8_test(string name, ri_env e);
  ri_test_fp8      t_fp8;
  ri_test_fp8_race t_race;
  ri_test_fp8_ext  t_ext;
  ri_test_fp8_desc t_desc;
  ri_test_perf_fp8 t_perf;
  case (name)
    "fp8": begin
      t_fp8 = new(e, name);
      return t_fp8;
    end
    "fp8_race": begin
      t_race = new(e, name);
      return t_race;
    end
    "fp8_ext": begin
      t_ext = new(e, name);
      return t_ext;
    end
    "fp8_desc": begin
      t_desc = new(e, name);
      return t_desc;
    end
    "perf_fp8": begin
      t_perf = new(e, name);
      return t_perf;
    end
    default: return null;
  endcase
endfunction
