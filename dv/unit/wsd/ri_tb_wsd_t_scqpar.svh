// t_scqpar: parity of the scale-record queue (FIFO ID 29). The stored parity of one
// record's push (the +NREC-th, default a random one of the first ten) is flipped, on the
// data field (+FIELD=0) or the control field (+FIELD=1), by forcing the queue's flip
// input for that push cycle: the register-file hook (ri_fifo_inj) is built only while
// ri_pkg::FIFO_IDS counts ID 29, and the common injection cell has its own tests. Data:
// that record is offered poisoned, one FIFO_DATA report when it is taken, every tile and
// record otherwise as expected. Control: one FIFO_CTRL report, the record is not offered
// nor any after it, no tile is delivered after the report; a flush leaves the decoder
// idle.
task automatic t_scqpar();
  int unsigned     field;
  int unsigned     nrec;
  int unsigned     br;
  int unsigned     kc;
  int unsigned     ks;
  bit              allow[][];
  longint unsigned cycles;
  if (!$value$plusargs("FIELD=%d", field)) field = 0;
  if (!$value$plusargs("NREC=%d", nrec)) nrec = $urandom_range(0, 9);
  ks = ks_of(1'b1, 0);
  br = (CFG_NAME == "sensor") ? 12 : 40;
  kc = 2 * ks;
  jobs = new(ks, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  allow = new[br];
  foreach (allow[b]) begin
    allow[b] = new[kc];
    foreach (allow[b][k]) allow[b][k] = 1'b1;
  end
  img = new(br, kc, 1'b1, 0);
  img.gen(40, 0, allow);
  img.encode(0);
  jobs.build(br, kc, 1, 1'b1, img.g_size(), 1'b1);
  expect_err = 1'b1;
  inj_rec    = nrec;
  inj_field  = field;
  inj_on     = 1'b1;
  $display("scqpar: field %s, record %0d, %0d jobs, %0d tiles", field ? "control" : "data",
           nrec, jobs.q.size(), img.tiles);
  if (field == 0) begin
    pois_rec = nrec;  // the checker expects that record poisoned
    run_cmd(img, jobs, cycles);
    if (err_seen.size() != 1 || err_seen[0].cls != ERR_FIFO_DATA || err_seen[0].src != SRC_WSD) begin
      fail($sformatf("%0d reports (first cls %0d), expected one FIFO_DATA", err_seen.size(),
                     (err_seen.size() != 0) ? err_seen[0].cls : 0));
    end
    if (n_recs <= nrec) fail("the injected record was not reached");
  end else begin
    longint unsigned t0;
    longint unsigned t_err;
    int unsigned     tiles_at_err;
    check_owed = 1'b0;
    load_spm(img);
    mdl = new();
    mdl.build(img, jobs);
    layer <= mk_layer(img, ks);
    repeat (3) @(posedge clk);
    foreach (jobs.q[i]) jq.push_back(jobs.q[i]);
    t0 = cyc;
    while (err_seen.size() == 0 && cyc - t0 < STALL_LIMIT) @(posedge clk);
    t_err = cyc;
    tiles_at_err = n_tiles;
    repeat (200) @(posedge clk);
    if (err_seen.size() != 1 || err_seen[0].cls != ERR_FIFO_CTRL || err_seen[0].src != SRC_WSD) begin
      fail($sformatf("%0d reports (first cls %0d), expected one FIFO_CTRL", err_seen.size(),
                     (err_seen.size() != 0) ? err_seen[0].cls : 0));
    end
    if (n_recs > nrec) fail($sformatf("%0d records taken, the failing one is %0d", n_recs, nrec));
    if (n_tiles > tiles_at_err + TPC) begin
      fail($sformatf("%0d tiles delivered after the report", n_tiles - tiles_at_err));
    end
    jq.delete();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (50) @(posedge clk);
    if (!idle) fail("decoder not idle after the flush");
  end
  if (!inj_done_seen) fail("the flip was never applied");
endtask
