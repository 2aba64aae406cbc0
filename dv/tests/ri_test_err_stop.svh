// ri_test_err_stop: queue stop and continue (CTRL.STOP_ON_ERR, CTRL.RESUME).
// With STOP_ON_ERR set:
// 1. [load, descriptor with an unknown opcode, store]: after the rejected descriptor's
//    ABORTED record the queue stops: STATUS.STOPPED, IRQ_STATUS.CMD_ERR, RING_CONS stays
//    at the rejected one + 1 for 3000 cycles, and the store's descriptor has been fetched
//    (its AR on the fetch ID). RESUME runs the store; STOPPED clears.
// 2. A store whose first B answers SLVERR (command error, abort) stops the queue the same
//    way; a store submitted while stopped is fetched (prefetching continues while
//    stopped) but does not run until RESUME.
// 3. STOP_ON_ERR clear again: an aborted command is followed at once by the next.
// The model predicts the aborts from the B rules and stops as the queue must.
class ri_test_err_stop extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  task expect_stopped(int cons, string what, longint t_from);
    bit [31:0] v;
    bit fetched = 0;
    longint da = ring_base + 64 * (cons & ((1 << ring_log2) - 1));
    wait_cons(cons);
    repeat (3000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(cons))
      ri_log::error($sformatf("%s: RING_CONS %0d while stopped, expected %0d", what, v[15:0],
                              cons));
    rd(REG_STATUS, v);
    if (!v[1]) ri_log::error($sformatf("%s: STATUS %08h, STOPPED not set", what, v));
    foreach (env.mon.ar_log_t[i])
      if (env.mon.ar_log_t[i] >= t_from && env.mon.ar_log_id[i] == AXI_ID_FETCH &&
          env.mon.ar_log_addr[i] == da)
        fetched = 1;
    if (!fetched)
      ri_log::error($sformatf("%s: descriptor %0d not fetched while the queue was stopped", what,
                              cons));
    // the model must predict CMD_ERR (the stopping record), then IRQ_STATUS against it
    v = 32'(env.model.exp_irq_status());
    if (!v[IRQ_CMD_ERR])
      ri_log::error($sformatf("%s: the model predicts IRQ_STATUS %01h without CMD_ERR", what,
                              v[3:0]));
    check_irq_status(what);
    env.apb.wr(REG_IRQ_STATUS, 32'(1 << IRQ_CMD_ERR));
    env.model.elog.ev_cmd_err = 0;
  endtask

  task resume(string what);
    bit [31:0] v;
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_STOP_ON_ERR) | (1 << CTRL_RESUME)));
    env.model.stopped = 0;
    env.model.doorbell(prod);
    wait_done();
    rd(REG_STATUS, v);
    if (v[1]) ri_log::error($sformatf("%s: STATUS %08h, STOPPED still set after RESUME", what, v));
  endtask

  virtual task body();
    int ra;
    int idx;
    bit [DESC_BITS-1:0] d;
    longint e1;
    longint t1;
    ra = spm_region(2048);
    submit();
    wait_done();
    init_regs(1);
    // ---- 1. rejected descriptor
    idx = next_idx();
    void'(load_to(spm_alloc(1024), 1024));
    d = '0;
    d[7:0] = 8'h07;
    d[31:16] = 16'(tag_next++);
    add(d);
    void'(store_from(ra, 1024));
    t1 = env.cycle();
    submit();
    if (!env.model.stopped) ri_log::error("model did not stop after the rejected descriptor");
    expect_stopped(idx + 2, "rejected descriptor", t1);
    resume("rejected descriptor");
    // ---- 2. store B error
    idx = next_idx();
    e1 = store_from(ra, 2048);
    void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + 2047, 0, AXI_RESP_SLVERR, 0));
    submit();
    if (!env.model.stopped) ri_log::error("model did not stop after the store error");
    wait_cons(idx + 1);
    void'(store_from(ra, 512));
    t1 = env.cycle();
    submit();  // model: stopped, executes nothing
    expect_stopped(idx + 1, "store error", t1);
    resume("store error");
    check_case("store error", idx, CPL_ABORTED, ERR_WR_BUS);
    // ---- 3. continue after an error
    init_regs(0);
    idx = next_idx();
    e1 = store_from(ra, 2048);
    void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + 2047, 0, AXI_RESP_DECERR, 0));
    void'(store_from(ra + 1024, 1024));
    submit();
    wait_done();
    check_case("continue", idx, CPL_ABORTED, ERR_WR_BUS);
    check_case("continue", idx + 1, CPL_OK, ERR_NONE);
    check_irq_status("continue");
  endtask
endclass
