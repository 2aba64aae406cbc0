// Factory of the scratchpad error-report tests: a burst of uncorrectable words under
// read-modify-write traffic (no report lost), and an uncorrectable word read by the
// earlier command's post-processor during command overlap (charged by its requester
// field). Maps a +TEST name to its class, or null when the name is not one of them. The
// classes are included here, inside ri_tests_pkg.
`include "ri_test_spmerr_burst.svh"
`include "ri_test_spmerr_ovl.svh"

function automatic ri_test_base make_spmerr_test(string name, ri_env e);
  ri_test_spmerr_burst t_burst;
  ri_test_spmerr_ovl   t_ovl;
  case (name)
    "spmerr_burst": begin
      t_burst = new(e, name);
      return t_burst;
    end
    "spmerr_ovl": begin
      t_ovl = new(e, name);
      return t_ovl;
    end
    default: return null;
  endcase
endfunction
