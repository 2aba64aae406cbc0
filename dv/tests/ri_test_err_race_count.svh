// ri_test_err_race_count: race of the requirements: a count mismatch found after part of
// its block row was scheduled. The image of a dense layer (three block rows) carries a
// POPCOUNT error in the header of tile position P of block row 0 (ri_test_err_fmt).
//   default    one K-slice per block row, P = the last tile of the K-slice (15 of 16 at
//              Vision-inference, 3 of 4 at Sensor-hub): the most good tiles, each with
//              its 16 values, that the first K-slice can put before the bad one.
//   +SLICE=1   two K-slices per block row, the error in the second slice of block row 0
//              (P = 20 of 32, 5 of 8): the first slice of all three block rows streams
//              before it.
// The probe (hierarchical references into the DUT) records every tile delivered to the
// bitmap scheduler with its accumulator entry (the block row within the pass) and every
// bundle the weight decoder's tile decoder cuts. The race happened when at least one tile
// of the bad tile's block row was delivered to the scheduler between the dispatch of the
// compute command and the FORMAT report; the test fails otherwise. MAC issue cycles
// before the flush are printed (the tiles "may have issued"). Outcome (errors chapter):
// record ABORTED, FORMAT, {block row 0, position P, POPCOUNT} at the header address; the
// abort flushes the partial sums with the banks, so a clean layer after it (same
// accumulator banks) runs exactly as the model predicts.
// The decoder checks a tile when it cuts the tile into a bundle (weight stream decoder
// chapter, Format checks) and reserves a value slot for each bundle before its reads; a
// tile reaches the scheduler some cycles after its bundle was cut. A tile of the same
// segment (block row and K-slice) can only be delivered before the bad tile's check when
// the cut of the bad tile's bundle waits for a value slot freed by that segment's own
// earlier bundles, that is when more bundles than value slots precede it in the segment.
class ri_test_err_race_count extends ri_test_err_fmt;
  typedef struct {
    longint t;
    int     entry;
  } tdel_s;
  bit     tprobing;
  tdel_s  tdel[$];
  longint cut_t[$];

  function new(ri_env e, string n);
    super.new(e, n);
    check = "popcount";
    if (multi == 0) bad_pos = CFG.WIN_CH / 4 - 1;
  endfunction

  // Tiles delivered to the scheduler (with their entry) and bundles cut by the decoder.
  task tprobe();
    while (tprobing) begin
      @(posedge env.axi_vif.clk);
      if (ri_tb_top.u_dut.tile_ready === 1'b1)
        for (int i = 0; i < CFG.WSD_TPC; i++)
          if (ri_tb_top.u_dut.tile_valid[i] === 1'b1)
            tdel.push_back('{t: env.cycle(), entry: int'(ri_tb_top.u_dut.tile[i].entry)});
      if (ri_tb_top.u_dut.u_wsd.u_tdec.fire === 1'b1) cut_t.push_back(env.cycle());
    end
  endtask

  virtual task body();
    int idx;
    ri_layer l;
    longint t0;
    longint t_err = -1;
    longint t_fl = -1;
    longint t_busy;
    longint t_first = -1;
    int ntiles = 0;
    int nown = 0;
    int ncut = 0;
    int nmac = 0;
    ri_probe_mon::err_s ev[$];
    t0 = env.cycle();
    env.prb.log_dense = 1;
    tprobing = 1;
    fork
      tprobe();
    join_none
    run_corrupt(idx, l);
    tprobing = 0;
    env.prb.log_dense = 0;
    env.prb.find_errs(ERR_FORMAT, t0, ev);
    if (ev.size() != 0) t_err = ev[0].t;
    foreach (env.prb.flush_t[i])
      if (env.prb.flush_t[i] >= t0 && t_fl < 0) t_fl = env.prb.flush_t[i];
    if (t_err < 0) begin
      ri_log::error("race: no FORMAT report seen");
      run_clean();
      return;
    end
    t_busy = t0;
    foreach (env.prb.busy_rise_t[i])
      if (env.prb.busy_rise_t[i] < t_err) t_busy = env.prb.busy_rise_t[i];
    foreach (tdel[i])
      if (tdel[i].t >= t_busy && tdel[i].t < t_err) begin
        ntiles++;
        if (tdel[i].entry == exp_brow) nown++;
        if (t_first < 0) t_first = tdel[i].t;
      end
    foreach (cut_t[i]) if (cut_t[i] >= t_busy && cut_t[i] <= t_err) ncut++;
    foreach (env.prb.mac_t[i])
      if (env.prb.mac_t[i] >= t_busy && (t_fl < 0 || env.prb.mac_t[i] < t_fl)) nmac++;
    ri_log::info($sformatf({"race: after dispatch the decoder cut %0d bundles, the first at ",
                            "+%0d, the FORMAT report at +%0d; first tile delivery at %s"},
                           ncut, (cut_t.size() != 0) ? cut_t[0] - t_busy : -1,
                           t_err - t_busy, (t_first < 0) ? "none before the report" :
                           $sformatf("+%0d", t_first - t_busy)));
    ri_log::info($sformatf({"race: %0d tile deliveries before the report, %0d of block row ",
                            "%0d; %0d MAC issue cycles before the flush"}, ntiles, nown,
                           exp_brow, nmac));
    if (nown == 0)
      ri_log::error($sformatf({"race not provoked: no tile of block row %0d reached the ",
                               "scheduler before the count check"}, exp_brow));
    else env.ecov.sample_race(ri_err_cov::RACE_COUNT_PART, 0);
    run_clean();
  endtask
endclass
