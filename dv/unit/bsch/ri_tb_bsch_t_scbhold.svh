// t_int4_scbhold: scale-record reports at the held corner (errors chapter, Internal FIFO
// parity, ID 30; bitmap scheduler chapter, Errors and FIFO injection). Rounds of random
// INT4 traffic, W4A8 and W4A16 by turns; between them, with the scheduler drained:
//   held by group-queue reports: ID 30 every write armed while the tiles of a directed
//     gend job are held back, until the first two records have entered the buffer (both
//     poisoned, the buffer holds two); then ID 13 every write (data field) for the whole
//     job, so every group issues with a group-queue report and the first record's report
//     waits behind them while the second failing record reaches the buffer head. The
//     model has every weight poisoned and sc_poison on every gend group (the group-queue
//     data error), the two records poisoned; expected reports: one ERR_FIFO_DATA from
//     SRC_BSCH per group (info its entry) and one per failing record (info its entry),
//     compared as a multiset of entries with the counts of each.
//   held by a flush cycle: ID 30 every write over a directed gend job of clean tiles, a
//     flush in the cycle after the first failing record is taken (its report waits in the
//     flush cycle); expected: exactly that record's report, after the flush.
// Race evidence (read from the design, never an expected value): n_scb_hold counts cycles
// in which a failing record is at the buffer head while an earlier record's report waits
// and a group-queue report, a tile-queue report or a flush holds it; n_scb_flush counts
// flush cycles with a record report waiting. The test requires both to have occurred.

// Directed job: every tile's weights and every gend group's sc_poison expected poisoned
// when all_pois; the first npois records (all with npois < 0) poisoned and their entries
// appended to rents; the job's group entries appended to gents.
task automatic scbh_job(input bit all_pois, input int npois, ref logic [7:0] rents[$],
                        ref logic [7:0] gents[$]);
  tile_t       t;
  tile_t       tm;
  wsc_t        r;
  int unsigned gid;
  int unsigned q0;
  bit          inj;
  q0 = exp_q.size();
  void'(gen.next_job());
  while (gen.out.size() != 0) begin
    t = gen.out.pop_front();
    tm = t;
    inj = 1'b0;
    if (all_pois) tm.poison = '1;
    if (t.seg_last && t.gend) begin
      if (gen.rec_out.size() == 0) fail("scbhold: gend tile without a scale record");
      r = gen.rec_out.pop_front();
      if (r.poison) fail("scbhold: directed record generated poisoned");
      model.rec = r;
      if (all_pois) model.rec.poison = 1'b1;
      if (npois != 0) begin
        model.rec.poison = 1'b1;
        inj = 1'b1;
        rents.push_back(r.entry);
        if (npois > 0) npois--;
      end
    end
    sq.push_back(t);
    sq_seq.push_back(tile_seq);
    gid = model.push(tm);
    sq_gid.push_back(gid);
    if (t.seg_last && t.gend) begin
      add_rec(r, gid);
      if (inj) rec_par_of[gid] = 1'b1;
    end
    tile_seq++;
    take_groups();
  end
  for (int unsigned i = q0; i < exp_q.size(); i++) gents.push_back(exp_q[i].grp.entry);
  // every record offered at once, in order (the buffer takes two)
  foreach (rq_lead[i]) rq_lead[i] = 100000;
endtask

// the reports of err_log against the expected entries, as a multiset (class, source,
// addr of each, count per entry)
task automatic scbh_check(input string tag, input logic [7:0] ents[$]);
  int unsigned want[int unsigned];
  int unsigned got[int unsigned];
  if (err_log.size() != ents.size())
    fail($sformatf("%s: %0d reports, expected %0d", tag, err_log.size(), ents.size()));
  foreach (ents[i]) want[ents[i]]++;
  foreach (err_log[i]) begin
    if (err_log[i].cls != ERR_FIFO_DATA || err_log[i].src != SRC_BSCH || err_log[i].addr != '0)
      fail($sformatf("%s: report %0d class %0d source %0d addr %h, expected FIFO_DATA, BSCH, 0",
                     tag, i, err_log[i].cls, err_log[i].src, err_log[i].addr));
    got[int'(err_log[i].info)]++;
  end
  foreach (want[e])
    if (!got.exists(e) || got[e] != want[e])
      fail($sformatf("%s: entry %0d reported %0d times, expected %0d", tag, e,
                     got.exists(e) ? got[e] : 0, want[e]));
  foreach (got[e])
    if (!want.exists(e)) fail($sformatf("%s: entry %0d reported, none expected", tag, e));
endtask

task automatic scbh_arm(input logic [FIFO_ID_W-1:0] id, input bit fbit);
  csr.inj_target = INJ_FIFO;
  csr.inj_every  = 1'b1;
  csr.inj_mask   = '0;
  csr.inj_mask[FIFO_ID_W-1:0] = id;
  csr.inj_mask[INJ_FIFO_CTRL_BIT] = fbit;
  csr.inj_arm    = 1'b1;
endtask

task automatic t_int4_scbhold();
  logic [7:0]  rents[$];
  logic [7:0]  gents[$];
  logic [7:0]  all[$];
  int unsigned rounds;
  int unsigned r0;
  int unsigned h0;
  int unsigned f0;
  int unsigned n_gq_rounds;
  int unsigned n_gq_raced;
  int unsigned n_fl_rounds;
  int unsigned t0;
  watchdog = 2000000;
  rounds = 12;
  gap_pct = 20;
  n_gq_rounds = 0;
  n_gq_raced = 0;
  n_fl_rounds = 0;
  for (int unsigned k = 0; k < rounds; k++) begin
    int4_setup(k[0]);
    gen.pat_mode       = PM_MIXED;
    gen.gend_pct       = 50;
    gen.one_tile       = 1'b0;
    gen.fixed_lo       = -1;
    gen.empty_pct      = 15;
    gen.null_job_pct   = 5;
    gen.poison_pct     = 15;
    gen.rec_poison_pct = 15;
    run_jobs($urandom_range(5, 30));
    // directed gend jobs of clean tiles and records, two or more segments
    gen.gend_pct       = 100;
    gen.null_job_pct   = 0;
    gen.empty_pct      = 0;
    gen.poison_pct     = 0;
    gen.rec_poison_pct = 0;
    gen.min_tiles      = (gen.ks >= 2) ? 2 : 1;
    gen.max_entries    = 6;
    // ---- held by group-queue reports
    rents.delete();
    gents.delete();
    err_log.delete();
    allow_err = 1'b1;
    r0 = n_rec_taken;
    h0 = n_scb_hold;
    gap_left = 100000;
    scbh_arm(FID_BSCH_SCB, 1'($urandom_range(0, 1)));
    run(2);
    scbh_job(1'b1, 2, rents, gents);
    t0 = cyc;
    while (n_rec_taken - r0 < rents.size() && cyc - t0 < 200) run(1);
    if (n_rec_taken - r0 != rents.size())
      fail($sformatf("scbhold: %0d of %0d records entered the buffer", n_rec_taken - r0,
                     rents.size()));
    // the last one enters at this edge; the buffer is full after it (no tile is taken yet)
    run(1);
    // the records are in the buffer, poisoned; every group from now on is poisoned in the
    // group queue (data field)
    scbh_arm(FID_BSCH_GQ, 1'b0);
    gap_left = 0;
    run_jobs(0);
    run(4);
    all = gents;
    foreach (rents[i]) all.push_back(rents[i]);
    scbh_check($sformatf("held by group-queue reports (round %0d)", k), all);
    if (rents.size() == 2) n_gq_rounds++;
    if (n_scb_hold != h0) n_gq_raced++;
    csr.inj_arm   = 1'b0;
    csr.inj_every = 1'b0;
    run(2);
    err_log.delete();
    allow_err = 1'b0;
    // ---- held by a flush cycle
    rents.delete();
    gents.delete();
    err_log.delete();
    allow_err = 1'b1;
    f0 = n_scb_flush;
    scbh_arm(FID_BSCH_SCB, 1'($urandom_range(0, 1)));
    run(2);
    scbh_job(1'b0, 1, rents, gents);
    flush_bad_take = 1'b1;
    t0 = cyc;
    while (flush_bad_take && cyc - t0 < 5000) run(1);
    if (flush_bad_take) fail("scbhold: no failing record taken for the flush case");
    flush_bad_take = 1'b0;
    csr.inj_arm   = 1'b0;
    csr.inj_every = 1'b0;
    run_jobs(0);
    run(4);
    scbh_check($sformatf("held by a flush cycle (round %0d)", k), rents);
    if (n_scb_flush == f0) fail("scbhold: the flush cycle had no record report waiting");
    else n_fl_rounds++;
    allow_err = 1'b0;
    gen.min_tiles   = 1;
  end
  gen.gend_pct       = 50;
  gen.null_job_pct   = 5;
  gen.empty_pct      = 15;
  gen.poison_pct     = 15;
  gen.rec_poison_pct = 15;
  run_jobs(100);
  report("int4_scbhold");
  $display("int4_scbhold: %0d group-queue rounds (%0d with the held corner, %0d cycles), %0d %s",
           n_gq_rounds, n_gq_raced, n_scb_hold, n_fl_rounds, "flush rounds");
  require(n_gq_rounds >= rounds / 2, "group-queue rounds with two failing records");
  require(n_gq_raced >= rounds / 2, "a failing record at the head while a report was held");
  require(n_fl_rounds == rounds, "a flush cycle with a record report waiting in every round");
endtask
