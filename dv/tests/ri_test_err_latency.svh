// ri_test_err_latency: recovery latency after a failed command (requirements, section 8:
// the next command issues its first read within 64 cycles of the last outstanding
// response). Memory latency 100..200 cycles, no backpressure, so many bursts are
// outstanding when the command fails. Two failures, each followed by a queued load:
//   load aborted by ERR_POLICY.RD_BUS on a DECERR beat a quarter into its range;
//   store aborted by a SLVERR B on its third burst.
// From the bus monitor: every burst of the failed command must have completed (RLAST or
// B) before the next command's first AR, and that AR must come at most 64 cycles after
// the failed command's last response. Both figures are printed and asserted.
class ri_test_err_latency extends ri_test_err_base;
  localparam int LIMIT = 64;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
  endfunction

  // First AR at or after t0 with an address in [lo, hi].
  function longint first_ar(longint t0, longint unsigned lo, longint unsigned hi);
    foreach (env.mon.ar_log_t[i])
      if (env.mon.ar_log_t[i] >= t0 && env.mon.ar_log_addr[i] >= lo &&
          env.mon.ar_log_addr[i] <= hi)
        return env.mon.ar_log_t[i];
    return -1;
  endfunction

  task measure(string what, longint t0, bit is_store, longint unsigned flo,
               longint unsigned fhi, longint unsigned nlo, longint unsigned nhi);
    longint t_next = first_ar(t0, nlo, nhi);
    longint t_last = -1;
    int n_bursts = 0;
    int n_done = 0;
    if (t_next < 0) begin
      ri_log::error({what, ": the next command issued no read"});
      return;
    end
    if (!is_store) begin
      foreach (env.mon.ar_log_t[i])
        if (env.mon.ar_log_t[i] >= t0 && env.mon.ar_log_addr[i] >= flo &&
            env.mon.ar_log_addr[i] <= fhi)
          n_bursts++;
      foreach (env.mon.rl_log_t[i])
        if (env.mon.rl_log_t[i] >= t0 && env.mon.rl_log_t[i] < t_next &&
            env.mon.rl_log_id[i] inside {AXI_ID_LOAD0, AXI_ID_LOAD1}) begin
          n_done++;
          t_last = env.mon.rl_log_t[i];
        end
    end else begin
      foreach (env.mon.wr_log[i]) begin
        ri_axi_wr_txn t = env.mon.wr_log[i];
        if (t.t_aw < t0 || t.addr < flo || t.addr > fhi) continue;
        n_bursts++;
        if (t.t_b >= 0 && t.t_b < t_next) begin
          n_done++;
          if (t.t_b > t_last) t_last = t.t_b;
        end
      end
    end
    ri_log::info($sformatf("%s: %0d bursts of the failed command, %0d answered before %s",
                           what, n_bursts, n_done, "the next command's first read"));
    if (n_done != n_bursts || n_bursts == 0)
      ri_log::error($sformatf("%s: %0d of %0d bursts answered before %s", what, n_done,
                              n_bursts, "the next command's first read"));
    $display("PERF recovery_%s cycles=%0d target<=%0d (last response cycle %0d, next AR %0d)",
             what, t_next - t_last, LIMIT, t_last, t_next);
    if (t_last >= 0 && t_next - t_last > LIMIT)
      ri_log::error($sformatf("%s: next command's first read %0d cycles after %s, limit %0d",
                              what, t_next - t_last, "the last response", LIMIT));
  endtask

  virtual task body();
    int n = (WBY == 32) ? 32768 : 4096;
    int ra;
    int rb;
    int idx;
    longint t0;
    longint e1;
    longint e2;
    env.acfg.ideal();
    env.acfg.rd_lat_min = 100;
    env.acfg.rd_lat_max = 200;
    env.acfg.wr_lat_min = 100;
    env.acfg.wr_lat_max = 200;
    ra = spm_region(n);
    rb = spm_alloc(n);
    submit();
    wait_done();
    // ---- aborted load
    set_policy(1 << 0);
    idx = next_idx();
    e1 = load_to(rb, n);
    env.errs.add_rd(e1 + n / 4, e1 + n / 4, AXI_RESP_DECERR, 0);
    e2 = load_to(rb, 2048);
    t0 = env.cycle();
    submit();
    set_rec(rec_k(idx), CPL_ABORTED, ERR_RD_BUS);
    wait_done();
    check_rec("aborted load", idx, CPL_ABORTED, ERR_RD_BUS);
    measure("after_load_abort", t0, 0, e1, e1 + n, e2, e2 + 2048);
    // ---- aborted store
    idx = next_idx();
    e1 = store_from(ra, n);
    void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + n - 1, 2, AXI_RESP_SLVERR, 0));
    e2 = load_to(rb, 2048);
    t0 = env.cycle();
    submit();
    set_rec(rec_k(idx), CPL_ABORTED, ERR_WR_BUS);
    outputs_maybe(env.model.exp_cpl[rec_k(idx)].cmd);
    wait_done();
    check_rec("aborted store", idx, CPL_ABORTED, ERR_WR_BUS);
    measure("after_store_abort", t0, 1, e1, e1 + n, e2, e2 + 2048);
  endtask
endclass
