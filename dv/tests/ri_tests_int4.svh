// Factory of the INT4-weight tests (layers of every group size and shape, odd counts,
// sparsity, depthwise, scales, poisoned scales, group ends of one entry, format errors,
// descriptor checks, band streaming, command overlap across weight types, throughput,
// errors on the INT4 path):
// maps a +TEST name to its class, or null when the name is not one of them.
`include "ri_test_int4_lib.svh"
`include "ri_test_int4.svh"
`include "ri_test_int4_fmt.svh"
`include "ri_test_int4_desc.svh"
`include "ri_test_int4_ext.svh"
`include "ri_test_int4_ovl.svh"
`include "ri_test_int4_perf.svh"
`include "ri_test_int4_err.svh"

function automatic ri_test_base make_int4_test(string name, ri_env e);
  ri_test_int4      t_int4;
  ri_test_int4_fmt  t_fmt;
  ri_test_int4_desc t_desc;
  ri_test_int4_ext  t_ext;
  ri_test_int4_ovl  t_ovl;
  ri_test_int4_perf t_perf;
  ri_test_int4_err  t_err;
  case (name)
    "int4": begin
      t_int4 = new(e, name);
      return t_int4;
    end
    "int4_fmt": begin
      t_fmt = new(e, name);
      return t_fmt;
    end
    "int4_desc": begin
      t_desc = new(e, name);
      return t_desc;
    end
    "int4_ext": begin
      t_ext = new(e, name);
      return t_ext;
    end
    "int4_ovl": begin
      t_ovl = new(e, name);
      return t_ovl;
    end
    "int4_perf": begin
      t_perf = new(e, name);
      return t_perf;
    end
    "int4_err": begin
      t_err = new(e, name);
      return t_err;
    end
    default: return null;
  endcase
endfunction
