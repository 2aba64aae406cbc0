// t_perf: the latency and throughput the bitmap scheduler chapter states, with the
// window always full (refilled the cycle after each release, which is one cycle low).
// Latency: a tile on the port to its group at t0 is five cycles when the buffer is full
// and the group closes in the tile's cycle: one dense seg_last tile (its first group),
// one null tile (marker group), and a bundle of two dense tiles ending a segment (a full
// group on Vision-inference), each on an idle scheduler.
// Throughput (groups per cycle from the first to the last issue of a run, segments of
// all KS tile columns, bundles of WSD_TPC tiles every cycle): dense tiles 1.00 on both
// configurations; uniformly random patterns (50 % of the bits) 0.97 on Vision-inference
// and 1.00 on Sensor-hub. Figures are compared after rounding to two decimals.
task automatic t_perf();
  tile_t       t;
  int unsigned gid;
  int unsigned lat;
  int unsigned i0;
  int unsigned c0;
  int unsigned c1;
  int unsigned ng;
  real         gpc;
  int          pct;
  watchdog = 400000;
  win.fill_min = 0;
  win.fill_max = 0;
  win.late_max = 0;
  gap_pct = 0;
  long_gap_pm = 0;
  max_bundle = 1'b1;
  run(20);
  // latency probes
  for (int unsigned k = 0; k < 3; k++) begin
    run(20);
    for (int unsigned w = 0; w < 200 && win_full !== 2'b11; w++) run(1);
    if (win_full !== 2'b11) fail("perf: window flags not both set before a latency probe");
    gen.buf_id = ~gen.buf_id;
    if (k == 2) begin
      t = gen.make_tile(16'hFFFF, 0, 5);
      add_tile(t);
      gid = model.first_gid;
    end
    t = gen.make_tile((k == 1) ? 16'h0000 : 16'hFFFF, $urandom_range(1, KS - 1), 5);
    t.seg_last = 1'b1;
    t.job_last = 1'b1;
    t.pg_last = 1'b1;
    add_tile(t);
    if (k != 2) gid = model.first_gid;
    while (!issue_cyc.exists(gid) && cyc < watchdog) run(1);
    run(8);
    lat = issue_cyc[gid] - last_fire_cyc;
    case (k)
      0: $display("perf: latency tile to t0, dense tile: %0d cycles, stated 5", lat);
      1: $display("perf: latency tile to t0, null tile: %0d cycles, stated 5", lat);
      default: $display("perf: latency tile to t0, two dense tiles: %0d cycles, stated 5", lat);
    endcase
    if (lat != 5) fail($sformatf("perf: latency %0d cycles, stated 5", lat));
    while (!drained()) run(1);
  end
  // throughput
  gen.full_seg = 1'b1;
  gen.empty_pct = 0;
  gen.null_job_pct = 0;
  gen.max_entries = 16;
  gen.slices_max = 2;
  for (int unsigned k = 0; k < 2; k++) begin
    gen.pat_mode = (k == 0) ? PM_DENSE : PM_RANDOM;
    run(20);
    i0 = model.next_id;
    run_jobs(100);
    ng = model.next_id - i0;
    c0 = issue_cyc[i0];
    c1 = issue_cyc[model.next_id - 1];
    gpc = real'(ng) / real'(c1 - c0 + 1);
    pct = int'(gpc * 100.0 + 0.5);
    $display("perf: %s tiles, %0d groups in %0d cycles: %0.3f groups per cycle",
             gen.pat_mode.name(), ng, c1 - c0 + 1, gpc);
    if (k == 0 && pct < 100)
      fail($sformatf("perf: dense %0.3f groups per cycle, stated 1.00", gpc));
    if (k == 1 && S > 8 && pct < 97)
      fail($sformatf("perf: random %0.3f groups per cycle, stated 0.97", gpc));
    if (k == 1 && S <= 8 && pct < 100)
      fail($sformatf("perf: random %0.3f groups per cycle, stated 1.00", gpc));
  end
  report("perf");
endtask
