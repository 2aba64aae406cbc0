// Factory of the weight-poison tests (poison carried per weight value from a poisoned
// 64-bit scratchpad sub-word to the products of that value only): maps a +TEST name to
// its class, or null when the name is not one of them. The class is included here,
// inside ri_tests_pkg.
`include "ri_test_wpois.svh"

function automatic ri_test_base make_wpois_test(string name, ri_env e);
  ri_test_wpois t_wpois;
  case (name)
    "wpois": begin
      t_wpois = new(e, name);
      return t_wpois;
    end
    default: return null;
  endcase
endfunction
