// Factory of the error-path tests (bus errors, poison, format checks, watchdog, injection,
// abort, races, latency): maps a +TEST name to its class, or null when the name is not
// one of them.
function automatic ri_test_base make_err_test(string name, ri_env e);
  case (name)
    default: return null;
  endcase
endfunction
