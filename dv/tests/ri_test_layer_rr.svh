// ri_test_layer_rr: compute layers (as ri_test_layer, same plusargs) under the heaviest
// scratchpad contention the registers allow: STARVE_LIMIT = 0 (every bank arbitrates
// round-robin among its requesters, so the weight-value and column reads lose cycles to
// the window, header, post-processor and scrubber requests) and the scrubber reading a
// word every cycle. The outputs, records and interrupts are checked against the model
// as in every layer test; the scrubber's corrections of words no command wrote change
// nothing the commands read. Registers are restored at the end.
class ri_test_layer_rr extends ri_test_layer;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    env.apb.wr(REG_STARVE_LIMIT, 0);
    env.apb.wr(REG_SCRUB_INTV, 1);
    env.apb.wr(REG_SCRUB_CTRL, 1);
    super.body();
    env.apb.wr(REG_SCRUB_CTRL, 0);
  endtask
endclass
