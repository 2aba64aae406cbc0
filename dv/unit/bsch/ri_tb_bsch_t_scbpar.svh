// t_int4_scbpar: scale-record buffer parity (errors chapter, Internal FIFO parity, ID 30;
// bitmap scheduler chapter, Errors and FIFO injection). Rounds of random INT4 traffic,
// W4A8 and W4A16 by turns; between them, with the scheduler drained (no record in flight,
// so the next record written into the buffer is the next one generated), an INJ_FIFO
// injection on ID 30 with a random field bit (the buffer has one field: either value
// reaches it) and a directed stream of gend jobs whose tiles and records are clean:
//   single shot: ARM stays set over three jobs; only the first record written after the
//     arm is expected poisoned (the model gets it with poison set, the port as
//     generated), so only its closing group carries sc_poison; exactly one
//     ERR_FIFO_DATA report from SRC_BSCH with info = that record's entry, addr 0, and one
//     o_inj_done pulse;
//   every write (inj_every): one job, every record poisoned and each one reported (one
//     ERR_FIFO_DATA per record, info its entry, in record order), no o_inj_done pulse.
// Every group is checked by the harness against the model (its sc_poison among the
// group fields at the select and accumulator cycles); no other report may appear.

task automatic scb_arm(input bit every, input bit fbit);
  csr.inj_target = INJ_FIFO;
  csr.inj_every  = every;
  csr.inj_mask   = '0;
  csr.inj_mask[FIFO_ID_W-1:0] = FID_BSCH_SCB;
  csr.inj_mask[INJ_FIFO_CTRL_BIT] = fbit;
  csr.inj_arm    = 1'b1;
endtask

// One generated job streamed; the records of its first npois gend segments are expected
// poisoned (all of them with npois < 0); their entries are appended to ents.
task automatic scb_job(input int npois, ref logic [7:0] ents[$]);
  tile_t       t;
  wsc_t        r;
  int unsigned gid;
  bit          npois_rec;
  void'(gen.next_job());
  while (gen.out.size() != 0) begin
    t = gen.out.pop_front();
    if (t.seg_last && t.gend && model.int4) begin
      if (gen.rec_out.size() == 0) fail("scbpar: gend tile without a scale record");
      r = gen.rec_out.pop_front();
      if (r.poison) fail("scbpar: directed record generated poisoned");
      model.rec = r;
      npois_rec = (npois != 0);
      if (npois != 0) begin
        model.rec.poison = 1'b1;
        ents.push_back(r.entry);
        if (npois > 0) npois--;
      end
      sq.push_back(t);
      sq_seq.push_back(tile_seq);
      gid = model.push(t);
      sq_gid.push_back(gid);
      add_rec(r, gid);
      if (npois_rec) rec_par_of[gid] = 1'b1;
      tile_seq++;
      take_groups();
    end else begin
      add_tile(t);
    end
  end
endtask

task automatic scb_check_reports(input string tag, input logic [7:0] ents[$]);
  if (err_log.size() != ents.size()) begin
    fail($sformatf("%s: %0d reports, expected %0d", tag, err_log.size(), ents.size()));
    return;
  end
  foreach (ents[i]) begin
    if (err_log[i].cls != ERR_FIFO_DATA || err_log[i].src != SRC_BSCH)
      fail($sformatf("%s: report %0d class %0d source %0d, expected FIFO_DATA from BSCH", tag,
                     i, err_log[i].cls, err_log[i].src));
    if (err_log[i].info != 32'(ents[i]) || err_log[i].addr != '0)
      fail($sformatf("%s: report %0d info %h addr %h, expected info %h addr 0", tag, i,
                     err_log[i].info, err_log[i].addr, ents[i]));
  end
endtask

task automatic t_int4_scbpar();
  logic [7:0]  ents[$];
  int unsigned inj0;
  int unsigned scp0;
  int unsigned rounds;
  int unsigned n_single;
  int unsigned n_every;
  int unsigned n_every_rec;
  bit          fbit;
  watchdog  = 2000000;
  rounds    = 8;
  gap_pct   = 20;
  n_single  = 0;
  n_every   = 0;
  n_every_rec = 0;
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
    run_jobs($urandom_range(5, 40));
    // directed jobs: every segment gend, clean tiles and records
    gen.gend_pct       = 100;
    gen.null_job_pct   = 0;
    gen.poison_pct     = 0;
    gen.rec_poison_pct = 0;
    fbit               = 1'($urandom_range(0, 1));
    // single shot, ARM left set over three jobs
    ents.delete();
    err_log.delete();
    allow_err = 1'b1;
    inj0 = n_inj_done;
    scp0 = model.n_scp;
    scb_arm(1'b0, fbit);
    scb_job(1, ents);
    scb_job(0, ents);
    scb_job(0, ents);
    run_jobs(0);
    run(4);
    if (ents.size() == 1) begin
      scb_check_reports($sformatf("single shot (field bit %0d)", fbit), ents);
      if (n_inj_done - inj0 != 1)
        fail($sformatf("scale-record single shot: %0d o_inj_done pulses", n_inj_done - inj0));
      if (model.n_scp - scp0 != 1)
        fail($sformatf("scale-record single shot: the model has %0d poisoned records",
                       model.n_scp - scp0));
      n_single++;
    end
    csr.inj_arm = 1'b0;
    run(2);
    // every write: one job, every record poisoned and reported
    ents.delete();
    err_log.delete();
    inj0 = n_inj_done;
    scb_arm(1'b1, !fbit);
    scb_job(-1, ents);
    run_jobs(0);
    run(4);
    scb_check_reports($sformatf("every write (field bit %0d)", !fbit), ents);
    if (n_inj_done != inj0)
      fail($sformatf("scale-record injection on every write: %0d o_inj_done pulses",
                     n_inj_done - inj0));
    if (ents.size() != 0) n_every++;
    n_every_rec += ents.size();
    csr.inj_arm   = 1'b0;
    csr.inj_every = 1'b0;
    run(2);
    allow_err = 1'b0;
  end
  gen.gend_pct       = 50;
  gen.null_job_pct   = 5;
  gen.poison_pct     = 15;
  gen.rec_poison_pct = 15;
  run_jobs(100);
  report("int4_scbpar");
  $display("int4_scbpar: %0d single shots, %0d every-write jobs with %0d records reported",
           n_single, n_every, n_every_rec);
  require(n_single == rounds, "a single shot on a gend record in every round");
  require(n_every >= rounds / 2 && n_every_rec >= rounds, "every-write jobs with records");
endtask
