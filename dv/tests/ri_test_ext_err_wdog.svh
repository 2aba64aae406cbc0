// ri_test_ext_err_wdog: a band load response withheld past WDOG_RD (errors chapter,
// Watchdogs; dataflow chapter, Band streaming: a watchdog TIMEOUT aborts). WDOG_RD is set
// to WDOG cycles, well above the longest natural response time of this bus (200 cycles of
// latency plus at most 32 / 4 bursts of 16 beats ahead on the R channel). The first read
// burst of band 2's load of a four-band layer (on LOAD0: each band's load task starts its
// alternation there) is withheld for 3*WDOG cycles. LOAD0 reports TIMEOUT (source AXI,
// address of the withheld burst, info[8] = 0 and the ID; record and capture against the
// model, which must predict this case); the
// record is ABORTED with class TIMEOUT and that address, written only after the withheld
// burst and every other outstanding burst were answered (late data accepted and dropped),
// with one flush; the bytes the block did store are the model's. The test fails when the
// withheld burst was never requested. A streaming layer runs clean afterwards.
class ri_test_ext_err_wdog extends ri_test_ext_err_base;
  localparam int WDOG = 1500;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function ri_layer shape();
    if (WBY == 32) return ext_conv1x1(8, 16, 64, 64, 0);
    return ext_conv1x1(8, 16, 16, 16, 0);
  endfunction

  virtual task body();
    ext_s   s;
    ext_s   s2;
    longint lo;
    longint hi;
    int     ru;
    s = queue_ext(shape(), 2, ri_gen_wmat::SP_RAND50);
    band_in_range(s, 2, lo, hi);
    ru = env.errs.add_rd_rule(AXI_ID_LOAD0, lo & ~longint'(WBY - 1), hi, 0,
                              ri_err_map::BEAT_ALL, 2'b00, '0, 3 * WDOG);
    set_limits(WDOG, 4096, 65536);
    clear_first();
    env.prb.log_dense = 1;
    submit();
    outputs_partial(cmd_of(s.idx));
    wait_done();
    env.prb.log_dense = 0;
    if (env.errs.rules[ru].fired != 1 || env.errs.fires[env.errs.fires.size() - 1].t_resp < 0)
      ri_log::error("the withheld band-load burst was never requested or never answered");
    else begin
      ri_err_map::fire_s f = env.errs.fires[env.errs.fires.size() - 1];
      ri_probe_mon::err_s to[$];
      longint t_rec;
      longint t_last = -1;
      env.prb.find_errs(ERR_TIMEOUT, 0, to);
      ri_log::info($sformatf("withheld burst %010h id %0d: AR at %0d, answered at %0d", f.addr,
                             f.id, f.t_addr, f.t_resp));
      if (to.size() == 0) ri_log::error("no TIMEOUT report on any unit's error output");
      else if (to[0].t - f.t_addr < WDOG || to[0].t - f.t_addr > WDOG + 20)
        ri_log::error($sformatf("TIMEOUT reported %0d cycles after the AR, limit %0d",
                                to[0].t - f.t_addr, WDOG));
      if (f.addr != (lo & ~longint'(WBY - 1)))
        ri_log::error($sformatf("withheld burst %010h is not the first of band 2's load (%010h)",
                                f.addr, lo & ~longint'(WBY - 1)));
      check_case("band load watchdog", s.idx, CPL_ABORTED, ERR_TIMEOUT);
      check_log_case("band load watchdog", ERR_TIMEOUT, SRC_AXI);
      t_rec = check_drained("band load watchdog", s.idx, (to.size() != 0) ? to[0].t : f.t_addr);
      foreach (env.mon.rl_log_t[i])
        if (env.mon.rl_log_id[i] == f.id && env.mon.rl_log_t[i] >= f.t_resp && t_last < 0)
          t_last = env.mon.rl_log_t[i];
      if (t_rec >= 0 && (t_last < 0 || t_rec <= t_last))
        ri_log::error($sformatf("record at %0d not after the withheld burst's RLAST (%0d)", t_rec,
                                t_last));
      void'(check_partial("band load watchdog"));
    end
    set_limits(4096, 4096, 65536);  // the reset values
    s2 = queue_ext(shape(), 2, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
    check_case("streaming layer after the watchdog abort", s2.idx, CPL_OK, ERR_NONE);
  endtask
endclass
