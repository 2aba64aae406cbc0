// ri_test_err_race_count: race of the requirements: a count mismatch found after part of
// its block row was scheduled. The image of a dense layer carries a POPCOUNT error in the
// header of tile position P of block row 0, so earlier tiles of the same block row stream
// before it. Default: one K-slice per block row, P = 9 of 16 tiles at Vision-inference, 2
// of 4 at Sensor-hub; the tiles delivered before the report can only be tiles 0..P-1 of
// block row 0 (the weight decoder chapter: tiles of the stream before the failing one
// have been delivered). +SLICE=1: two K-slices per block row, the error in the second
// slice of block row 0 (P = 20 of 32, 5 of 8), so the first slice of all three block rows
// streams before it. The probe counts tile deliveries to the bitmap scheduler between the
// dispatch of the compute command and the FORMAT report; the test fails when there were
// none (any delivery includes the first tiles of block row 0, the first in the stream).
// MAC issue cycles before the flush are printed (the tiles "may have issued"). Outcome:
// record ABORTED, FORMAT, {block row 0, position P, POPCOUNT} at the header address; the
// abort flushes the partial sums with the banks, so a clean layer after it (same
// accumulator banks) runs exactly as the model predicts.
class ri_test_err_race_count extends ri_test_err_fmt;
  function new(ri_env e, string n);
    super.new(e, n);
    check = "popcount";
  endfunction

  virtual task body();
    int idx;
    ri_layer l;
    longint t0;
    longint t_err = -1;
    longint t_fl = -1;
    int ntiles = 0;
    int nmac = 0;
    ri_probe_mon::err_s ev[$];
    t0 = env.cycle();
    env.prb.log_dense = 1;
    run_corrupt(idx, l);
    env.prb.log_dense = 0;
    env.prb.find_errs(ERR_FORMAT, t0, ev);
    if (ev.size() != 0) t_err = ev[0].t;
    foreach (env.prb.flush_t[i])
      if (env.prb.flush_t[i] >= t0 && t_fl < 0) t_fl = env.prb.flush_t[i];
    if (t_err < 0) ri_log::error("race: no FORMAT report seen");
    else begin
      longint t_busy = t0;
      foreach (env.prb.busy_rise_t[i])
        if (env.prb.busy_rise_t[i] < t_err) t_busy = env.prb.busy_rise_t[i];
      foreach (env.prb.tile_t[i])
        if (env.prb.tile_t[i] >= t_busy && env.prb.tile_t[i] < t_err) ntiles++;
      foreach (env.prb.mac_t[i])
        if (env.prb.mac_t[i] >= t_busy && (t_fl < 0 || env.prb.mac_t[i] < t_fl)) nmac++;
      ri_log::info($sformatf("race: %0d tile deliveries, %0d MAC issue cycles before %s", ntiles,
                             nmac, "the report and the flush"));
      if (ntiles == 0)
        ri_log::error({"race not provoked: no tile of the block row was scheduled before ",
                       "the count check"});
      else env.ecov.sample_race(ri_err_cov::RACE_COUNT_PART, 0);
    end
    run_clean();
  endtask
endclass
