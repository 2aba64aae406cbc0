// Factory of the random regression test and of the reference model's directed tests
// (dv/tests/model): maps a +TEST name to its class, or null when the name is not one of
// them.
`include "ri_test_rand_err.svh"
`include "ri_test_rand.svh"
`include "model/ri_test_load_id.svh"

function automatic ri_test_base make_rand_test(string name, ri_env e);
  ri_test_rand    t_rand;
  ri_test_load_id t_load_id;
  case (name)
    "rand": begin
      t_rand = new(e, name);
      return t_rand;
    end
    "load_id": begin
      t_load_id = new(e, name);
      return t_load_id;
    end
    default: return null;
  endcase
endfunction
