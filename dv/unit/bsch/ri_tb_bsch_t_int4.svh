// t_int4: INT4 weights (dataflow chapter, Weight groups (INT4); numerics chapter, INT4
// weights; interfaces chapter, wsc_t and grp_t) against the model: values converted from
// the nibbles (W4A8 the INT8 value, W4A16 the exact BF16 value; the upper value bits are
// random), int4 on every group, gend / scale / sc_poison on exactly the group that closes
// a seg_last && gend segment (null gend tiles: a marker group with gend), grouping, row
// tags and window columns as INT8 / BF16, and the INT4 spacing at every issue
// (check_spacing4; the FP32 spacing too with W4A16). Suffix a8: INT8 activations, a16:
// BF16. The K-slice is min(G/4, WIN_CH/4) (a8) or min(G/4, WIN_CH/8) (a16) tile columns
// with a random G. Modes:
//   int4_a8, int4_a16    mixed patterns, half the jobs gend; random bundles and gaps,
//                        then full bundles; records offered 0..8 tiles early
//   int4_space_*         window always full, full bundles: one-entry jobs of one tile,
//                        every job gend (1-tile segments of one entry back to back: each
//                        group waits one cycle), then two-entry jobs and fills of 0..4
//                        cycles (the other entry's group after a gend group issues
//                        without a bubble)
//   int4_late_*          30 % of the records offered only 0..20 cycles after their tile
//                        was taken: the closing group is held until its record is there
//   int4_null_*          most segments empty: null gend tiles (marker groups with gend)
//   int4_flush           flushes at random points, W4A8 and W4A16 by turns
task automatic int4_setup(input bit bf);
  int unsigned g4;
  g4 = (32 << $urandom_range(0, 3)) / 4;
  layer.wt_int4 = 1'b1;
  layer.gsel    = 2'($clog2(g4 / 8));
  layer.dtype   = bf ? DT_BF16 : DT_INT8;
  model.int4    = 1'b1;
  model.dtype   = layer.dtype;
  gen.int4      = 1'b1;
  gen.bf16      = bf;
  gen.ks        = (g4 < (bf ? KSB : KS)) ? g4 : (bf ? KSB : KS);
  layer.ks_cols = 5'(gen.ks);
endtask

task automatic t_int4(input string mode);
  int unsigned njobs;
  bit          bf;
  watchdog = 2000000;
  bf = (mode.len() > 4 && mode.substr(mode.len() - 3, mode.len() - 1) == "a16");
  int4_setup(bf);
  njobs = SENSOR ? 800 : 1500;
  gen.pat_mode     = PM_MIXED;
  gen.empty_pct    = 15;
  gen.null_job_pct = 5;
  gen.max_entries  = 6;
  gen.gend_pct     = 50;
  gen.row_pct      = bf ? 30 : 0;
  gap_pct          = 20;
  long_gap_pm      = 4;
  if (mode == "int4_space_a8" || mode == "int4_space_a16") begin
    win.fill_min = 0;
    win.fill_max = 0;
    win.late_max = 0;
    gap_pct      = 0;
    long_gap_pm  = 0;
    max_bundle   = 1'b1;
    gen.pat_mode = PM_LOW;
    gen.row_pct  = 0;
    gen.gend_pct = 100;
    gen.one_tile = 1'b1;
    gen.empty_pct = 0;
    gen.null_job_pct = 0;
    gen.slices_max = 8;
    gen.fixed_lo = $urandom_range(0, NE - 2);
    gen.fixed_n  = 1;
    run_jobs(njobs / 2);
    report({mode, " one entry"});
    gen.fixed_n  = 2;
    gen.gend_pct = 70;
    win.fill_max = 4;  // groups wait for a fill, then leave the queue back to back
    run_jobs(njobs / 2);
  end else if (mode == "int4_flush") begin
    for (int unsigned k = 0; k < 100; k++) begin
      jobs_left = 1000000;
      run($urandom_range(5, 400));
      flush_req = 1'b1;
      run(1);
      jobs_left = 0;
      run(2);
      int4_setup(k[0]);
      gen.row_pct = k[0] ? 30 : 0;
    end
    flush_req = 1'b1;
    run(2);
    run_jobs(200);
  end else begin
    if (mode == "int4_late_a8" || mode == "int4_late_a16") begin
      rec_late_pct = 30;
      rec_late_max = 20;
      gen.gend_pct = 70;
    end
    if (mode == "int4_null_a8" || mode == "int4_null_a16") begin
      gen.empty_pct    = 60;
      gen.null_job_pct = 20;
      gen.gend_pct     = 70;
      gen.max_entries  = 10;
    end
    run_jobs(njobs);
    report({mode, " phase 1"});
    max_bundle = 1'b1;
    gen.pat_mode = PM_RANDOM;
    run_jobs(njobs);
  end
  report(mode);
  $display("%s: INT4 %0d gend jobs, %0d scale records, %0d taken (%0d late, %0d %s), %0d %s",
           mode, gen.n_gend_jobs, gen.n_rec, n_rec_taken, n_rec_late, n_rec_hold,
           "groups held for them", n_wsc_wait, "record wait cycles");
  $display("%s: model %0d gend groups (%0d null, %0d poisoned records), %0d spaced (gdep);",
           mode, model.n_gend, model.n_gend_mk, model.n_scp, model.n_gdep);
  $display("%s: %0d gdep issued, %0d two cycles after their gend predecessor; %0d %s", mode,
           n_gdep_seen, n_gdep_wait, n_g4_b2b, "groups after a gend group checked for a bubble");
  if (bf)
    $display("%s: FP32: %0d dep issued, %0d back-to-back checks", mode, n_dep_seen, n_b2b_check);
  if (mode != "int4_flush") begin
    require(n_issued > 0 && n_acc_tiles == gen.n_tiles, "every generated tile taken");
    require(n_mac == n_issued && n_acc == n_issued, "every group at the MAC and accumulator");
    require(n_rec_taken == gen.n_rec && gen.n_rec > 0, "every scale record taken");
    require(model.n_gend == gen.n_rec, "one gend group per record");
  end else begin
    require(n_flush >= 100 && n_dropped > 0, "flushes with groups in flight");
    require(n_rec_taken > 100, "scale records between the flushes");
  end
  require(model.n_gend > 0 && model.n_scp > 0, "gend groups, some with a poisoned record");
  require(model.n_pois > 0 || mode == "int4_space_a8" || mode == "int4_space_a16",
          "poisoned slots");
  if (mode == "int4_space_a8" || mode == "int4_space_a16")
    require(n_gdep_seen >= 200 && n_gdep_wait >= 100 && n_g4_b2b >= 100,
            "gend groups of one entry back to back (spaced) and of two entries (not spaced)");
  else if (mode != "int4_flush")
    require(n_g4_b2b >= 50, "groups right after a gend group of another entry");
  if (mode == "int4_late_a8" || mode == "int4_late_a16")
    require(n_rec_late >= 50 && n_rec_hold >= 50, "late records holding their group");
  if (mode == "int4_null_a8" || mode == "int4_null_a16")
    require(gen.n_gend_null >= 100 && model.n_gend_mk == gen.n_gend_null, "null gend tiles");
  if (mode == "int4_a16") require(n_dep_seen > 0 && n_b2b_check > 0, "FP32 spacing under INT4");
endtask

// t_int4_gqpar: group queue parity with INT4 (errors chapter, ID 13; bitmap scheduler
// chapter, Errors): with the scheduler drained, a single shot on the data field of the
// next group-queue write, and a gend job of one entry and one tile of one non-zero (one
// group, which closes the segment). Expected: its weights issue poisoned and its
// sc_poison is set (clean tile, clean record), one ERR_FIFO_DATA report from SRC_BSCH
// with info = the entry, one o_inj_done pulse. W4A8 and W4A16 by turns.
task automatic t_int4_gqpar();
  tile_t       t;
  tile_t       tm;
  wsc_t        r;
  int unsigned gid;
  int unsigned inj0;
  int unsigned rounds;
  watchdog = 1500000;
  rounds = 8;
  gap_pct = 20;
  for (int unsigned k = 0; k < rounds; k++) begin
    int4_setup(k[0]);
    gen.pat_mode = PM_MIXED;
    gen.gend_pct = 50;
    gen.one_tile = 1'b0;
    gen.fixed_lo = -1;
    gen.poison_pct = 15;
    gen.rec_poison_pct = 15;
    run_jobs($urandom_range(5, 40));
    err_log.delete();
    allow_err = 1'b1;
    inj0 = n_inj_done;
    csr.inj_target = INJ_FIFO;
    csr.inj_every  = 1'b0;
    csr.inj_mask   = '0;
    csr.inj_mask[FIFO_ID_W-1:0] = FID_BSCH_GQ;
    csr.inj_mask[INJ_FIFO_CTRL_BIT] = 1'b0;
    csr.inj_arm    = 1'b1;
    gen.pat_mode = PM_SINGLE;
    gen.gend_pct = 100;
    gen.one_tile = 1'b1;
    gen.empty_pct = 0;
    gen.null_job_pct = 0;
    gen.fixed_lo = $urandom_range(0, NE - 1);
    gen.fixed_n = 1;
    gen.poison_pct = 0;
    gen.rec_poison_pct = 0;
    void'(gen.next_job());
    t = gen.out.pop_front();
    r = gen.rec_out.pop_front();
    if (gen.out.size() != 0 || !t.gend || t.count != 1) fail("gqpar: directed job not one gend tile");
    tm = t;
    tm.poison = '1;
    model.rec = r;
    model.rec.poison = 1'b1;
    sq.push_back(t);
    sq_seq.push_back(tile_seq);
    gid = model.push(tm);
    sq_gid.push_back(gid);
    add_rec(r, gid);
    tile_seq++;
    take_groups();
    run_jobs(0);
    csr.inj_arm = 1'b0;
    run(4);
    tq_check_report("group queue data-field injection", ERR_FIFO_DATA, t.entry);
    if (n_inj_done - inj0 != 1)
      fail($sformatf("group queue data-field injection: %0d o_inj_done pulses",
                     n_inj_done - inj0));
    allow_err = 1'b0;
    gen.empty_pct = 15;
    gen.null_job_pct = 5;
  end
  run_jobs(100);
  report("int4_gqpar");
  require(model.n_scp >= rounds, "gend groups poisoned by the injection");
endtask
