// ri_test_err_race_last: race of the requirements: a bus error on the last beat of a
// burst whose earlier beats already reached the scratchpad (operands of the array are
// scratchpad-resident in this release, so the load's destination is where the beats
// land first). A one-burst load (16 beats from a 4 KiB boundary) to a destination 5 bytes
// past a word boundary; the agent answers SLVERR on the last beat and withholds that beat
// for 60 cycles. The probe checks that DMA writes of words made only of earlier beats were
// accepted by the scratchpad before the failing beat's R handshake; the test fails if
// none was.
//   policy clear: the failed beat's lanes are written poisoned (also the destination lane
//     shared with beat 14), earlier lanes unpoisoned; record POISONED, class RD_BUS. A
//     store of the whole destination checks every byte (model).
//   policy set (ERR_POLICY.RD_BUS): the load aborts (ABORTED, RD_BUS, the beat address);
//     the earlier words stay written: a store of the lanes made only of beats 0..14
//     returns them unpoisoned; the lanes of the failed beat are undefined.
class ri_test_err_race_last extends ri_test_err_base;
  localparam int BEATS = 16;
  localparam int DOFF = 5;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
  endfunction

  task one(bit pol);
    int n = BEATS * WBY;
    int reg_a = spm_region(n + 2 * WBY);
    int dst = reg_a + DOFF;
    int idx;
    int early = 0;
    int ru;
    longint ea;
    longint lb;
    longint t_bad;
    submit();
    wait_done();
    set_policy(pol ? 1 : 0);
    clear_first();
    ea = ext_alloc(2 * 4096);
    ea = (ea + 4095) / 4096 * 4096;
    begin
      byte unsigned b[];
      ri_dma_op op = new();
      b = new[n];
      foreach (b[i]) b[i] = 8'($urandom);
      env.put_ext(ea, b);
      op.dir = 0;
      op.ext_addr = ea;
      op.spm_addr = dst;
      op.row_bytes = n;
      idx = next_idx();
      add_dma(op);
    end
    lb = ea + (BEATS - 1) * WBY;
    env.errs.add_rd(lb, lb, AXI_RESP_SLVERR, 0);
    ru = env.errs.add_rd_rule(-1, ea, ea, 0, ri_err_map::BEAT_LAST, 2'b00, '0, 60, 1);
    env.prb.log_dense = 1;
    submit();
    wait_done();
    env.prb.log_dense = 0;
    t_bad = env.errs.fires[env.errs.fires.size() - 1].t_resp;
    if (env.errs.rules[ru].fired != 1 || t_bad < 0)
      ri_log::error("race: the held last beat was never sent");
    // words whose bytes all come from beats 0..14: dst words up to (dst + 15*WBY) / WBY - 1
    foreach (env.prb.dma_wr[i])
      if (env.prb.dma_wr[i].t < t_bad && env.prb.dma_wr[i].addr >= reg_a / WBY &&
          env.prb.dma_wr[i].addr < (dst + (BEATS - 1) * WBY) / WBY)
        early++;
    ri_log::info($sformatf("policy %0d: %0d earlier words written before the failing beat (%0d)",
                           pol, early, t_bad));
    if (early == 0)
      ri_log::error({"race not provoked: no earlier word reached the scratchpad before the ",
                     "failing beat"});
    else env.ecov.sample_race(ri_err_cov::RACE_LAST_BEAT, 0);
    if (pol) begin
      check_case("last-beat error, abort policy", idx, CPL_ABORTED, ERR_RD_BUS);
      // The model leaves the whole region of the aborted load undefined (which words
      // reached the scratchpad before the abort depends on timing). Here the probe shows
      // the earlier beats written before the failing one (one burst, in order, 20-cycle
      // latency against the 60-cycle hold), so the lanes holding no byte of the failed
      // beat are taken as written, with the model's values.
      for (int a = reg_a; a < ((dst + (BEATS - 1) * WBY) & ~7); a++) env.model.spm_def[a] = 1;
      void'(store_from(reg_a, ((dst + (BEATS - 1) * WBY) & ~7) - reg_a));
    end else begin
      check_case("last-beat error, default policy", idx, CPL_POISONED, ERR_RD_BUS);
      void'(store_from(reg_a, n + 2 * WBY));
    end
    submit();
    wait_done();
    check_log_case("last-beat error", ERR_RD_BUS, SRC_DMA);
  endtask

  virtual task body();
    env.acfg.ideal();
    env.acfg.rd_lat_min = 20;
    env.acfg.rd_lat_max = 20;
    one(0);
    one(1);
  endtask
endclass
