// ri_test_err_race_ue: race of the requirements: an uncorrectable word arriving in the
// cycle a command aborts for another reason. A DMA store reads a scratchpad region in
// which word K holds a double-bit error (planted by the scratchpad injection) while the B
// of its first burst answers SLVERR. The scratchpad reports SPM_UE when the store reads
// word K; the DMA engine reports WR_BUS when the B arrives. With an ideal bus the two
// report cycles are fixed functions of K and the write latency, so the test measures the
// distance (probe of the two units' error outputs) and moves K until both reports are on
// the error outputs in the same cycle. Which report comes first is a cycle-level event:
// the test hands the model the reports the probe saw, with their cycles and ERRI_*
// indices (observed_reports), and the model decides by the errors chapter's precedence
// (same cycle: the DMA report, lower index; UE first: SPM_UE) and predicts the rest: a
// report not seen because the abort stopped the read leaves the word as planted.
// Checked every trial: one flush and one DMA-abort rise, the record and the first-error
// capture (class, source, address, detail, MULTI, tag) against the model; at the end a
// later read of the word returns it poisoned without a new report (scoreboard and
// capture against the model). The test fails if the alignment is never reached.
class ri_test_err_race_ue extends ri_test_err_base;
  localparam int NW = 64;
  localparam int TRIALS = 14;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
  endfunction

  virtual task body();
    int ra;
    int kw = 24;
    int wlat = 4;
    bit hit = 0;
    int hit_k = -1;
    env.acfg.ideal();
    env.acfg.wr_lat_min = wlat;
    env.acfg.wr_lat_max = wlat;
    ra = spm_region(NW * WBY);
    submit();
    wait_done();
    for (int trial = 0; trial < TRIALS && !hit; trial++) begin
      int idx;
      longint e1;
      longint t0;
      longint tw = -1;
      longint tu = -1;
      int off;
      int nfl;
      int nab;
      ri_probe_mon::err_s ev[$];
      clear_first();
      plant(ra + kw * WBY, 73'h3);
      t0 = env.cycle();
      idx = next_idx();
      e1 = store_from(ra, NW * WBY);
      void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + NW * WBY - 1, 0, AXI_RESP_SLVERR, 0));
      submit();
      wait_done();
      env.prb.find_errs(-1, t0, ev);
      foreach (ev[i]) begin
        if (ev[i].idx == ERRI_DMA && ev[i].cls == ERR_WR_BUS && tw < 0) tw = ev[i].t;
        if (ev[i].idx == ERRI_SPM && ev[i].cls == ERR_SPM_UE && tu < 0) tu = ev[i].t;
      end
      nfl = env.prb.n_flush(t0, env.cycle());
      nab = 0;
      foreach (env.prb.abort_rise_t[i]) if (env.prb.abort_rise_t[i] >= t0) nab++;
      if (tw < 0) begin
        ri_log::error($sformatf("trial %0d: no WR_BUS report", trial));
        break;
      end
      off = (tu < 0) ? 1000 : int'(tu - tw);
      ri_log::info($sformatf("trial %0d: word %0d, WR_BUS at %0d, SPM_UE at %0d, distance %0d",
                             trial, kw, tw, tu, off));
      if (nfl != 1 || nab != 1)
        ri_log::error($sformatf("trial %0d: %0d flush pulses and %0d DMA-abort rises, expected 1",
                                trial, nfl, nab));
      // which report comes first is a cycle-level event: the model takes the probe's
      // reports (cycle and unit index of each) and applies the chapter's precedence
      begin
        int     oc[$];
        int     oi[$];
        longint ot[$];
        foreach (ev[i]) begin
          oc.push_back(ev[i].cls);
          oi.push_back(ev[i].idx);
          ot.push_back(ev[i].t);
        end
        env.model.observed_reports(idx, oc, oi, ot);
      end
      check_model_rec($sformatf("race trial %0d", trial), idx);
      check_log($sformatf("race trial %0d", trial));
      if (env.model.exp_cpl[rec_k(idx)].rec.status != CPL_ABORTED)
        ri_log::error($sformatf("trial %0d: the model does not abort the store", trial));
      if (tu >= 0) env.ecov.sample_race(ri_err_cov::RACE_UE_ABORT, off);
      if (off == 0) begin
        hit = 1;
        hit_k = kw;
      end else if (tu < 0) begin
        // the abort came before the word was read: rewrite it cleanly (so no later store
        // meets it) and try an earlier word
        void'(load_to(ra + kw * WBY, WBY));
        submit();
        wait_done();
        kw = kw / 2;
      end else begin
        kw = kw - off;
        if (kw < 1 || kw >= NW) begin
          // out of the region: move the write latency instead
          kw = 24;
          wlat = wlat + 7;
          env.acfg.wr_lat_min = wlat;
          env.acfg.wr_lat_max = wlat;
        end
      end
    end
    if (!hit) begin
      ri_log::error("race not provoked: SPM_UE and WR_BUS never reported in the same cycle");
      return;
    end
    // a later read returns the word poisoned, with no new report
    begin
      longint ea;
      clear_first();
      // the model holds the word as stored and poisoned (planted, then read in the hit
      // trial)
      ea = store_from(ra + hit_k * WBY, WBY);
      submit();
      wait_done();
      check_log("later read of the poisoned word");
    end
  endtask
endclass
