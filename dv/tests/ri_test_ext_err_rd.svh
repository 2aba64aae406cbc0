// ri_test_ext_err_rd: a read error on the load of band n+1 of a streaming layer while band
// n computes (dataflow chapter, Band streaming: errors). A dense 1x1 convolution of four
// bands, long enough per band that a band's compute outlasts the next band's load under
// 200-cycle memory. The fault is one beat a quarter into band 2's input rows (no halo: only
// band 2's load reads it): an SLVERR beat, then in a second layer one RPOISON lane. The
// race is checked from the monitors, and the test fails when it did not happen: when the
// error beat arrives every burst of band 1's load has been answered and band 0's store
// has started (so band 0's compute is done and band 2's cannot start before its load
// ends: the array works on band 1), and the MAC array issues within 4 cycles of it.
//   default policy (+POLICY=0): each layer completes POISONED with class RD_BUS
//     (RPOISON), err_addr the beat address, err_info the RRESP and the load ID of the
//     beat's burst (band 2's load task alternates from LOAD0); record, capture, outputs,
//     poisoned output lanes and the poison count against the model. A third layer, a
//     3x3 convolution, has a DECERR beat in a halo row that bands 1 and 2 both load.
//   abort policy (+POLICY=1, ERR_POLICY.RD_BUS and RPOISON set): each layer aborts:
//     record ABORTED with that class and address, written only after every outstanding
//     load and store burst was answered (AXI monitor), one flush; bytes the aborted
//     command stored are the model's; the next streaming layer runs clean.
// Both policies: the band index of the failing load comes from the probe on the band
// sequencer and must be 2; a confirmed race (band 2's load failing while band 1 computes)
// is sampled into the error coverage (race bin band_load).
class ri_test_ext_err_rd extends ri_test_ext_err_base;
  int pol;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("POLICY=%d", pol));
  endfunction

  function ri_layer shape();
    // Vision-inference: 2 pixel groups of 512 issue cycles per band; Sensor-hub: 8 groups
    // of 128 (dense weights, one slot group per cycle)
    if (WBY == 32) return ext_conv1x1(8, 16, 128, 128, 64);
    return ext_conv1x1(8, 16, 32, 16, 24);
  endfunction

  task one(bit poison_lane);
    ext_s   s;
    longint lo;
    longint hi;
    longint fa;
    longint ba;
    longint t0;
    longint t_err;
    int     cls = poison_lane ? ERR_RPOISON : ERR_RD_BUS;
    bit [1:0] resp = poison_lane ? 2'b00 : AXI_RESP_SLVERR;
    string  what;
    if (poison_lane) what = $sformatf("RPOISON on band 2's load, policy %0d", pol);
    else what = $sformatf("SLVERR on band 2's load, policy %0d", pol);
    s = queue_ext(shape(), 2, ri_gen_wmat::SP_DENSE);
    band_in_range(s, 2, lo, hi);
    fa = lo + (hi - lo + 1) / 4;
    ba = fa & ~longint'(WBY - 1);
    if (poison_lane) env.errs.add_rd(fa & ~longint'(7), (fa & ~longint'(7)) + 7, 2'b00, 1);
    else env.errs.add_rd(ba, ba, AXI_RESP_SLVERR, 0);
    clear_first();
    env.prb.log_dense = 1;
    t0 = env.cycle();
    submit();
    if (pol) outputs_partial(cmd_of(s.idx));
    wait_done();
    env.prb.log_dense = 0;
    // ---- the race
    t_err = first_err_beat(t0);
    if (t_err < 0) ri_log::error({what, ": the error beat was never sent"});
    else begin
      longint b1lo;
      longint b1hi;
      int     n1 = 0;
      int     late = 0;
      int     dmin = 1 << 30;
      longint b0lo;
      longint b0hi;
      longint t_st0 = -1;
      band_in_range(s, 1, b1lo, b1hi);
      foreach (env.mon.ar_log_t[i])
        if (env.mon.ar_log_t[i] >= t0 && env.mon.ar_log_addr[i] >= (b1lo & ~longint'(WBY - 1))
            && env.mon.ar_log_addr[i] <= b1hi) begin
          longint tl = rlast_of(i);
          n1++;
          if (tl < 0 || tl >= t_err) late++;
        end
      foreach (env.prb.mac_t[i]) begin
        longint d = (env.prb.mac_t[i] > t_err) ? env.prb.mac_t[i] - t_err : t_err -
            env.prb.mac_t[i];
        if (d < dmin) dmin = int'(d);
      end
      // band 0's store started: band 0's compute was done (its output buffer full)
      band_out_range(s, 0, b0lo, b0hi);
      foreach (env.mon.wr_log[i])
        if (env.mon.wr_log[i].t_aw >= t0 && env.mon.wr_log[i].addr >= (b0lo & ~longint'(WBY - 1))
            && env.mon.wr_log[i].addr <= b0hi && (t_st0 < 0 || env.mon.wr_log[i].t_aw < t_st0))
          t_st0 = env.mon.wr_log[i].t_aw;
      ri_log::info($sformatf("%s: error beat at %0d; band 1 load %0d bursts, %0d answered %s",
                             what, t_err, n1, n1 - late,
                             $sformatf("before it; band 0 store from %0d; %s %0d cycles away",
                                       t_st0, "nearest MAC issue", dmin)));
      if (n1 == 0 || late != 0)
        ri_log::error({what, ": race not seen: band 1's load was not complete at the error"});
      if (t_st0 < 0 || t_st0 >= t_err)
        ri_log::error({what, ": race not seen: band 0's compute was not done at the error"});
      if (dmin > 4)
        ri_log::error({what, ": race not seen: the MAC array was not issuing at the error"});
      if (check_band_index(what, cls, t0, 0, 2) == 2 && n1 != 0 && late == 0 && t_st0 >= 0 &&
          t_st0 < t_err && dmin <= 4)
        env.ecov.sample_race(ri_err_cov::RACE_BAND_LOAD, dmin);
    end
    // ---- the record
    if (env.model.exp_cpl[rec_k(s.idx)].rec.err_addr_lo != ba[31:0])
      ri_log::error($sformatf("%s: the model's record names %08h, not the error beat %010h",
                              what, env.model.exp_cpl[rec_k(s.idx)].rec.err_addr_lo, ba));
    if (pol) begin
      check_case(what, s.idx, CPL_ABORTED, cls);
      void'(check_drained(what, s.idx, t_err));
      void'(check_partial(what));
    end else begin
      cpl_rec_t r;
      check_case(what, s.idx, CPL_POISONED, cls);
      // the poisoned input lane must reach the outputs (count and lanes: scoreboard)
      if (written_rec(cmd_of(s.idx), r) && r.poison_count == 0)
        ri_log::error({what, ": no poisoned output lane counted"});
    end
    check_log_case(what, cls, SRC_DMA);
    env.errs.rd.pop_back();
  endtask

  // Default policy only: a DECERR beat in a halo row of a 3x3 convolution, which the loads
  // of bands 1 and 2 both read: both loads take it poisoned (model), the record names the
  // first one (band 1's load).
  task halo();
    ext_s    s;
    ri_layer l = (WBY == 32) ? ext_conv1x1(8, 16, 32, 32, 0) : ext_conv1x1(8, 8, 16, 16, 0);
    longint  lo1;
    longint  hi1;
    longint  lo2;
    longint  hi2;
    longint  ba;
    int      nerr = 0;
    longint  t0;
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    s = queue_ext(l, 2, ri_gen_wmat::SP_RAND50);
    band_in_range(s, 1, lo1, hi1);
    band_in_range(s, 2, lo2, hi2);
    // input row 3: the third row of band 1's load, the first of band 2's
    ba = (s.ext_in + 3 * l.in_row_pitch + l.in_row_pitch / 2) & ~longint'(WBY - 1);
    if (!(ba >= lo1 && ba <= hi1 && ba >= lo2 && ba <= hi2))
      ri_log::error("test layout: the halo beat is not read by bands 1 and 2");
    env.errs.add_rd(ba, ba, AXI_RESP_DECERR, 0);
    clear_first();
    t0 = env.cycle();
    submit();
    wait_done();
    foreach (env.mon.r_err_log_t[i]) if (env.mon.r_err_log_t[i] >= t0) nerr++;
    ri_log::info($sformatf("DECERR in a halo row: %0d error beats", nerr));
    if (nerr != 2) ri_log::error($sformatf("DECERR in a halo row: %0d error beats, expected 2",
                                           nerr));
    check_case("DECERR in a halo row", s.idx, CPL_POISONED, ERR_RD_BUS);
    env.errs.rd.pop_back();
  endtask

  virtual task body();
    ext_s s;
    if (pol) set_policy((1 << 0) | (1 << 1));
    one(0);
    one(1);
    if (!pol) halo();
    // the next streaming layer after the errors runs clean
    s = queue_ext(shape(), 2, ri_gen_wmat::SP_RAND50, 5, 3);
    submit();
    wait_done();
    check_case("clean layer after the read errors", s.idx, CPL_OK, ERR_NONE);
  endtask
endclass
