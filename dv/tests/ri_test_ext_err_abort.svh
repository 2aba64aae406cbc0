// ri_test_ext_err_abort: software abort (CTRL.SW_ABORT) in the middle of a streaming
// layer while a band load, a band compute and a band store are all in flight (dataflow
// chapter, Band streaming: abort; errors chapter, abort sequence). A six-band 3x3
// convolution under 200-cycle memory; the test waits until the AXI monitor shows a load
// and a store burst outstanding while the MAC array issues, then writes SW_ABORT. It
// fails unless the same holds at the cycle the abort pulse reaches the core (probe). The
// record is ABORTED with class SW_ABORT, written only after every outstanding load and
// store burst was answered, with one flush; the bytes the block did store are the model's.
// The next streaming layer, a different shape, runs clean.
class ri_test_ext_err_abort extends ri_test_ext_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function ri_layer shape3x3();
    ri_layer l = (WBY == 32) ? conv1x1(12, 16, 48, 64) : conv1x1(12, 12, 16, 16);
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.out_row_pitch = l.out_w * l.out_pix_pitch + 16;
    return l;
  endfunction

  virtual task body();
    ext_s   s;
    ext_s   s2;
    bit     ok;
    longint t_ab;
    int     nab0;
    s = queue_ext(shape3x3(), 2, ri_gen_wmat::SP_RAND50);
    // the operand loads first, the streaming command alone afterwards
    begin
      bit [DESC_BITS-1:0] c = pending.pop_back();
      void'(pending_irq.pop_back());
      submit();
      wait_done();
      s.idx = next_idx();
      add(c);
    end
    clear_first();
    env.prb.log_dense = 1;
    nab0 = env.prb.sw_abort_t.size();
    env.model.sw_abort(s.idx);
    submit();
    outputs_partial(cmd_of(s.idx));
    wait_all_in_flight(200000, ok);
    if (!ok) ri_log::error("load, compute and store never in flight together");
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    wait_done();
    env.prb.log_dense = 0;
    if (env.prb.sw_abort_t.size() == nab0) ri_log::error("no software-abort pulse in the core");
    else begin
      t_ab = env.prb.sw_abort_t[$];
      if (!all_in_flight_at("software abort", t_ab, 16))
        ri_log::error("race not seen: load, compute and store not all in flight at the abort");
      check_case("software abort mid-stream", s.idx, CPL_ABORTED, ERR_SW_ABORT);
      check_log_case("software abort mid-stream", ERR_SW_ABORT, SRC_CP);
      void'(check_drained("software abort mid-stream", s.idx, t_ab));
      void'(check_partial("software abort mid-stream"));
    end
    // next command: a streaming 1x1 layer
    s2 = queue_ext((WBY == 32) ? ext_conv1x1(6, 16, 32, 48, 0) : ext_conv1x1(6, 8, 8, 12, 0), 1,
                   ri_gen_wmat::SP_RAND50, 2, 0);
    submit();
    wait_done();
    check_case("streaming layer after the abort", s2.idx, CPL_OK, ERR_NONE);
  endtask
endclass
