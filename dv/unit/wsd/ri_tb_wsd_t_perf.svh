// t_perf: the same tiles (patterns and columns) decoded as INT8 and as INT4 weights, with
// every port and the tile ready high, K-slice WIN_CH/4 in both (G = 256: the INT4 jobs
// end a group every 64 tile columns), one pass, two pixel groups. Target (value fetch at the
// INT8 rate): the INT4 command takes no more cycles than the INT8 one. +PAT selects the
// pattern class (1 dense, 0 random), +DENS the tile density. +SEG1=1 measures instead
// (no target) INT4 segments of one single-bit tile each, G = 32, with and without gend,
// the case where the scale reads load the metadata port most.
task automatic t_perf();
  int unsigned     br;
  int unsigned     kc;
  int unsigned     dens;
  int unsigned     pat;
  bit              allow[][];
  longint unsigned c8;
  longint unsigned c4;
  ri_tb_wsd_img    im8;
  int unsigned     seg1;
  if (!$value$plusargs("SEG1=%d", seg1)) seg1 = 0;
  if (seg1 != 0) begin
    t_perf_seg1();
    return;
  end
  if (!$value$plusargs("DENS=%d", dens)) dens = 100;
  if (!$value$plusargs("PAT=%d", pat)) pat = 1;
  rdy_pct  = 100;
  trdy_pct = 100;
  br       = NE / 2;
  kc       = 4 * KS8;
  allow    = new[br];
  foreach (allow[b]) begin
    allow[b] = new[kc];
    foreach (allow[b][k]) allow[b][k] = 1'b1;
  end
  img = new(br, kc, 1'b1, 3);
  img.gen(dens, pat, allow);
  img.encode(0);
  im8 = new(br, kc, 1'b0, 3);
  foreach (img.rows[b]) begin
    im8.rows[b] = img.rows[b];
    foreach (im8.rows[b][k]) begin
      for (int j = 0; j < 16; j++) begin
        if (j < $countones(im8.rows[b][k].pattern)) im8.rows[b][k].vals[j] = im8.rand_val();
      end
    end
  end
  im8.encode(0);
  jobs = new(KS8, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  jobs.build(br, kc, 2, 1'b0, 256, 1'b0);
  run_cmd(im8, jobs, c8);
  jobs = new(KS8, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  jobs.build(br, kc, 2, 1'b1, 256, 1'b1);
  run_cmd(img, jobs, c4);
  $display("perf: %0d tiles per command, INT8 %0d cycles, INT4 %0d cycles (%0d records)",
           2 * img.tiles, c8, c4, n_recs);
  if (c4 > c8) fail($sformatf("INT4 slower than INT8: %0d > %0d cycles", c4, c8));
endtask

task automatic t_perf_seg1();
  int unsigned     br;
  int unsigned     kc;
  int unsigned     ks;
  bit              allow[][];
  longint unsigned cg;
  longint unsigned cn;
  int unsigned     r0;
  rdy_pct  = 100;
  trdy_pct = 100;
  ks       = ks_of(1'b1, 0);
  br       = NE / 2;
  kc       = 4 * ks;
  allow    = new[br];
  foreach (allow[b]) begin
    allow[b] = new[kc];
    for (int unsigned s = 0; s < kc / ks; s++) begin
      allow[b][s*ks+$urandom_range(0, ks - 1)] = 1'b1;
    end
  end
  img = new(br, kc, 1'b1, 0);
  img.gen(100, 2, allow);
  img.encode(0);
  jobs = new(ks, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  jobs.build(br, kc, 2, 1'b1, 32, 1'b0);
  run_cmd(img, jobs, cn);
  r0 = n_recs;
  jobs = new(ks, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  jobs.build(br, kc, 2, 1'b1, 32, 1'b1);
  run_cmd(img, jobs, cg);
  $display("perf seg1 (measured, no target): %0d one-tile segments per command, %0d cycles without gend, %0d with gend (%0d records)",
           2 * img.tiles, cn, cg, n_recs - r0);
endtask
