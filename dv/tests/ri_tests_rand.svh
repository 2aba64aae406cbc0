// Factory of the random regression test: maps a +TEST name to its class, or null when
// the name is not one of them.
`include "ri_test_rand_err.svh"
`include "ri_test_rand.svh"

function automatic ri_test_base make_rand_test(string name, ri_env e);
  ri_test_rand t_rand;
  case (name)
    "rand": begin
      t_rand = new(e, name);
      return t_rand;
    end
    default: return null;
  endcase
endfunction
