// ri_test_err_race_scrub: race of the requirements: the scrubber correcting a word that
// DMA writes in the same cycle. A region R of 512 words ahead of the scrubber's address
// (read from the probe; the address is kept while the scrubber is disabled) gets a
// single-bit error in every word (scratchpad injection on every write of a load). Then
// the scrubber runs at interval 2 (half a word per cycle) while a DMA load rewrites R at
// about a word per cycle, so the load catches up with the scrubber inside R. The probe
// logs the scrubber's read grants and the DMA write grants with their word addresses;
// the race happened when DMA wrote a word 1..3 cycles after the scrubber's read of it was
// granted (the read is being corrected; its write-back is not yet written). The model is
// told of the injection (inject_spm with EVERY) and of every scrubber read the probe
// logged, each with whether it was granted before the load's write of its word
// (scrub_read); it predicts the outcome (scratchpad chapter, drop rule): the DMA data
// stays: a store of R returns exactly the load's data, unpoisoned; CE_SPM counts the
// scrubber's corrections (checked against the model after every attempt); no error is
// captured (checked against the model). Up to six attempts with different distances; the
// test fails if the race never happened. Every word the scrubber reads during the test
// was written before, so it meets no undefined word (the model flags such a read).
class ri_test_err_race_scrub extends ri_test_err_base;
  localparam int NW = 512;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 1500000;
  endfunction

  // Runs the scrubber at interval 1 until it has made a read; returns its next address.
  task scrub_pos(output int s);
    int n0 = env.prb.scrub.size();
    env.prb.log_dense = 1;
    env.apb.wr(REG_SCRUB_INTV, 1);
    env.apb.wr(REG_SCRUB_CTRL, 1);
    for (int i = 0; i < 5000 && env.prb.scrub.size() == n0; i++) @(posedge env.axi_vif.clk);
    env.apb.wr(REG_SCRUB_CTRL, 0);
    repeat (10) @(posedge env.axi_vif.clk);
    env.prb.log_dense = 0;
    for (int i = n0; i < env.prb.scrub.size(); i++) env.model.scrub_read(env.prb.scrub[i].addr);
    if (env.prb.scrub.size() == n0) begin
      ri_log::error("scrubber made no read within 5000 cycles of being enabled");
      s = 0;
    end else s = env.prb.scrub[$].addr + 1;
  endtask

  virtual task body();
    int words = CFG.SPM_BYTES / WBY;
    int def_n = (WBY == 32) ? 262144 : CFG.SPM_BYTES;
    bit hit = 0;
    int r0 = 0;
    bit [31:0] v;
    env.acfg.ideal();
    env.acfg.rd_lat_min = 10;
    env.acfg.rd_lat_max = 10;
    void'(spm_region(def_n));
    submit();
    wait_done();
    clear_first();
    for (int att = 0; att < 6 && !hit && ri_log::n_err == 0; att++) begin
      int s;
      int nsr = 0;
      longint t0;
      int first_wr[int];
      int n1;
      int idx;
      int ld_cmd;
      int n_sr;
      scrub_pos(s);
      if (s + 64 + NW > def_n / WBY) begin
        if (def_n / WBY < words) begin
          ri_log::error("race: scrubber would leave the defined area");
          break;
        end
        // wrap the scrubber to the start of the scratchpad
        n1 = env.prb.scrub.size();
        env.prb.log_dense = 1;
        env.apb.wr(REG_SCRUB_CTRL, 1);
        for (int i = 0; i < 4 * words && env.prb.scrub[$].addr > 8; i++)
          @(posedge env.axi_vif.clk);
        env.apb.wr(REG_SCRUB_CTRL, 0);
        repeat (10) @(posedge env.axi_vif.clk);
        env.prb.log_dense = 0;
        for (int i = n1; i < env.prb.scrub.size(); i++)
          env.model.scrub_read(env.prb.scrub[i].addr);
        s = env.prb.scrub[$].addr + 1;
      end
      r0 = s + 16 + 8 * att;
      ri_log::info($sformatf("attempt %0d: scrubber at word %0d, region words %0d..%0d", att, s,
                             r0, r0 + NW - 1));
      // plant a single-bit error in every word of R
      arm(INJ_TGT_SPM, 73'(1) << 9, 1);
      env.model.inject_spm(73'(1) << 9, 1);
      void'(load_to(r0 * WBY, NW * WBY));
      submit();
      wait_done();
      env.apb.wr(REG_INJ_CTRL, 0);
      env.model.inject_spm_off();
      env.apb.wr(REG_ERR_CLEAR, 32'h2);
      env.model.clear_ce();
      // the race: the scrubber at half a word per cycle, the load behind it
      idx = next_idx();
      void'(load_to(r0 * WBY, NW * WBY));
      t0 = env.cycle();
      env.prb.log_dense = 1;
      env.apb.wr(REG_SCRUB_INTV, 2);
      env.apb.wr(REG_SCRUB_CTRL, 1);
      submit();
      wait_done();
      env.apb.wr(REG_SCRUB_CTRL, 0);
      repeat (10) @(posedge env.axi_vif.clk);
      env.prb.log_dense = 0;
      foreach (env.prb.dma_wr[i])
        if (env.prb.dma_wr[i].t >= t0 && !first_wr.exists(env.prb.dma_wr[i].addr))
          first_wr[env.prb.dma_wr[i].addr] = i;
      // every scrubber read of the attempt to the model, with whether it came before the
      // load's write of its word
      ld_cmd = env.model.exp_cpl[rec_k(idx)].cmd;
      n_sr = 0;
      foreach (env.prb.scrub[i]) begin
        longint ts = env.prb.scrub[i].t;
        int w = env.prb.scrub[i].addr;
        if (ts < t0) continue;
        n_sr++;
        env.model.scrub_read(w, (first_wr.exists(w) && env.prb.dma_wr[first_wr[w]].t > ts) ?
                             ld_cmd : -1);
      end
      foreach (env.prb.scrub[i]) begin
        longint ts = env.prb.scrub[i].t;
        int w = env.prb.scrub[i].addr;
        if (ts < t0 || w < r0 || w >= r0 + NW || !first_wr.exists(w)) continue;
        begin
          longint td = env.prb.dma_wr[first_wr[w]].t;
          if (td > ts) nsr++;
          if (td >= ts + 1 && td <= ts + 3) begin
            ri_log::info($sformatf("race: scrubber read of word %0d granted at %0d, DMA write %0d",
                                   w, ts, td));
            env.ecov.sample_race(ri_err_cov::RACE_SCRUB_DMA, int'(td - ts - 2));
            hit = 1;
          end
        end
      end
      rd(REG_CE_SPM, v);
      ri_log::info($sformatf("attempt %0d: %0d scrubber reads, %0d before the DMA write, %s %0d",
                             att, n_sr, nsr, "CE_SPM", v));
      if (v != 32'(env.model.ce_spm))
        ri_log::error($sformatf("attempt %0d: CE_SPM %0d, model expects %0d", att, v,
                                env.model.ce_spm));
    end
    if (!hit)
      ri_log::error("race not provoked: no DMA write 1..3 cycles after a scrubber read of it");
    // the DMA data stayed everywhere in the last region
    void'(store_from(r0 * WBY, NW * WBY));
    submit();
    wait_done();
    check_log("scrubber race");
    check_irq_status("scrubber race");
  endtask
endclass
