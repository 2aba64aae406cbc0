// Factory of the weight-poison tests (poison carried per weight value from a poisoned
// 64-bit scratchpad sub-word to the products of that value only): maps a +TEST name to
// its class, or null when the name is not one of them.
function automatic ri_test_base make_wpois_test(string name, ri_env e);
  return null;
endfunction
