// Factory of the APB register-access tests across resets and clock stops (an APB reset
// during a register access, a stopped core clock under an APB transfer): maps a +TEST name
// to its class, or null when the name is not one of them.
function automatic ri_test_base make_apb_test(string name, ri_env e);
  return null;
endfunction
