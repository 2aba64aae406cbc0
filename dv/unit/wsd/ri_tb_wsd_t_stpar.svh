// t_stpar: parity of the walker's control state, the cursor valid bits (+FID=34,
// FID_WSD_CURV) and the epoch (+FID=35, FID_WSD_EPOCH), injected through the register
// fields (INJ_CTRL target INJ_FIFO, single shot, inj_mask naming the ID and, +FIELD, the
// field bit; either value reaches a one-field storage). The shot is armed after a random
// number of cycles (+ARM, default 60 to 150) into an INT8 stream of two pixel groups.
// Expected (errors chapter, control state): o_inj_done pulses once, exactly one report,
// class CTRL_PAR from the decoder, no tile delivered after the report (at most the bundle
// of the report cycle), every tile before it as the model gives it.
task automatic t_stpar();
  int unsigned     fid;
  int unsigned     field;
  int unsigned     arm;
  int unsigned     br;
  int unsigned     kc;
  int unsigned     ks;
  int unsigned     tiles_at_err;
  bit              allow[][];
  longint unsigned t0;
  bit              done_seen;
  int unsigned     n_done;
  if (!$value$plusargs("FID=%d", fid)) fid = 34;
  if (!$value$plusargs("FIELD=%d", field)) field = $urandom_range(0, 1);
  if (!$value$plusargs("ARM=%d", arm)) arm = $urandom_range(60, 150);
  ks = ks_of(1'b0, 0);
  br = (CFG_NAME == "sensor") ? 12 : 40;
  kc = 2 * ks;
  jobs = new(ks, NE);
  jobs.set_ranges(br, kc, 1'b0);
  allow = new[br];
  foreach (allow[b]) begin
    allow[b] = new[kc];
    foreach (allow[b][k]) allow[b][k] = 1'b1;
  end
  img = new(br, kc, 1'b0, 0);
  img.gen(40, 0, allow);
  img.encode(0);
  jobs.build(br, kc, 2, 1'b0, img.g_size(), 1'b0);
  expect_err = 1'b1;
  check_owed = 1'b0;
  $display("stpar: FIFO ID %0d, field bit %0d, armed at cycle %0d, %0d jobs, %0d tiles", fid,
           field, arm, jobs.q.size(), img.tiles);
  load_spm(img);
  mdl = new();
  mdl.build(img, jobs);
  layer <= mk_layer(img, ks);
  repeat (3) @(posedge clk);
  foreach (jobs.q[i]) jq.push_back(jobs.q[i]);
  t0 = cyc;
  n_done = 0;
  done_seen = 1'b0;
  while (err_seen.size() == 0 && cyc - t0 < STALL_LIMIT) begin
    @(posedge clk);
    if (cyc - t0 == arm) begin
      csr.inj_target <= 4'(INJ_FIFO);
      csr.inj_every  <= 1'b0;
      csr.inj_mask   <= 73'(fid) | (73'(field) << INJ_FIFO_CTRL_BIT);
      csr.inj_arm    <= 1'b1;
    end
    if (inj_done) begin
      n_done++;
      csr.inj_arm <= 1'b0;
    end
  end
  tiles_at_err = n_tiles;
  $display("stpar: report at cycle %0d after %0d tiles", cyc - t0, n_tiles);
  repeat (200) begin
    @(posedge clk);
    if (inj_done) n_done++;
  end
  if (n_done != 1) fail($sformatf("o_inj_done pulsed %0d times, expected once", n_done));
  if (err_seen.size() != 1 || err_seen[0].cls != ERR_CTRL_PAR || err_seen[0].src != SRC_WSD) begin
    fail($sformatf("%0d reports (first cls %0d src %0d), expected one CTRL_PAR from the decoder",
                   err_seen.size(), (err_seen.size() != 0) ? err_seen[0].cls : 0,
                   (err_seen.size() != 0) ? err_seen[0].src : 0));
  end
  if (n_tiles > tiles_at_err + TPC) begin
    fail($sformatf("%0d tiles delivered after the report", n_tiles - tiles_at_err));
  end
  if (mdl.tq.size() == 0) fail("the stream ended before the report: nothing was checked");
  jq.delete();
  inj_done_seen = 1'b1;
endtask
