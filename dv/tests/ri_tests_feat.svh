// Factory of the feature tests (BF16, output formats, activation table, pooling,
// residual): maps a +TEST name to its class, or null when the name is not one of them.
function automatic ri_test_base make_feat_test(string name, ri_env e);
  case (name)
    default: return null;
  endcase
endfunction
