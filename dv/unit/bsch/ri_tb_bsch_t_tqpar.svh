// t_tqpar: tile queue parity (bitmap scheduler chapter, Errors and FIFO injection; errors
// chapter, Internal FIFO parity, ID 14). Between rounds of random traffic, with the
// scheduler drained (so the next tile written into the tile queue is known), a single
// shot is armed for FIFO ID 14 and a new job is streamed:
//   data field: the job's first tile, generated with no poisoned value, is expected with
//     every weight poisoned (the model gets it with every value's poison set, the port as
//     generated), every group checked by the harness; exactly one ERR_FIFO_DATA report
//     from SRC_BSCH with info = the tile's entry; one o_inj_done pulse; the job completes;
//   control field: neither that tile nor any after it is used: no group issues for 300
//     cycles, o_idle stays low, exactly one ERR_FIFO_CTRL report (info = entry) and one
//     o_inj_done pulse; a flush then empties the scheduler, which runs clean traffic.
// Groups issued by the harness are checked against the model as in every test; after
// the injections no further report may appear.

task automatic tq_arm(input bit ctrl);
  csr.inj_target = INJ_FIFO;
  csr.inj_every  = 1'b0;
  csr.inj_mask   = '0;
  csr.inj_mask[FIFO_ID_W-1:0] = FID_BSCH_TQ;
  csr.inj_mask[INJ_FIFO_CTRL_BIT] = ctrl;
  csr.inj_arm    = 1'b1;
endtask

// one injected job; returns the entry field of its first tile
task automatic tq_job(input bit ctrl, output logic [7:0] entry, output bit pois_new);
  tile_t t;
  bit    first;
  void'(gen.next_job());
  first = 1'b1;
  entry = '0;
  pois_new = 1'b0;
  while (gen.out.size() != 0) begin
    t = gen.out.pop_front();
    if (first) begin
      tile_t tm;
      entry = t.entry;
      // the poison comes from the injection alone: a tile with non-zeros, clean at the port
      if (!ctrl) t.poison = '0;
      pois_new = !ctrl && t.count != 0;
      tm = t;
      if (!ctrl) tm.poison = '1;
      sq.push_back(t);
      sq_gid.push_back(model.push(tm));
      take_groups();
      first = 1'b0;
    end else begin
      add_tile(t);
    end
  end
endtask

task automatic tq_check_report(input string tag, input logic [3:0] cls, input logic [7:0] entry);
  if (err_log.size() != 1) begin
    fail($sformatf("%s: %0d reports, expected one", tag, err_log.size()));
  end else begin
    if (err_log[0].cls != cls)
      fail($sformatf("%s: report class %0d, expected %0d", tag, err_log[0].cls, cls));
    if (err_log[0].src != SRC_BSCH)
      fail($sformatf("%s: report source %0d", tag, err_log[0].src));
    if (err_log[0].info != 32'(entry) || err_log[0].addr != '0)
      fail($sformatf("%s: report info %h addr %h, expected info %h addr 0", tag,
                     err_log[0].info, err_log[0].addr, entry));
  end
endtask

task automatic t_tqpar();
  logic [7:0]  entry;
  int unsigned issued0;
  int unsigned inj0;
  int unsigned rounds;
  int unsigned n_pois_tiles;
  bit          pois_new;
  watchdog = 1500000;
  gen.pat_mode = PM_MIXED;
  gap_pct = 20;
  rounds = 8;
  n_pois_tiles = 0;
  for (int unsigned r = 0; r < rounds; r++) begin
    run_jobs($urandom_range(5, 40));
    // data field: the tile's weights issue poisoned, the stream continues
    err_log.delete();
    allow_err = 1'b1;
    inj0  = n_inj_done;
    tq_arm(1'b0);
    tq_job(1'b0, entry, pois_new);
    if (pois_new) n_pois_tiles++;
    run_jobs(0);
    csr.inj_arm = 1'b0;
    run(4);
    tq_check_report("data-field injection", ERR_FIFO_DATA, entry);
    if (n_inj_done - inj0 != 1)
      fail($sformatf("data-field injection: %0d o_inj_done pulses", n_inj_done - inj0));
    allow_err = 1'b0;
    // control field: the tile and every later one are held until the flush
    run_jobs($urandom_range(5, 40));
    err_log.delete();
    allow_err = 1'b1;
    inj0    = n_inj_done;
    issued0 = n_issued;
    tq_arm(1'b1);
    tq_job(1'b1, entry, pois_new);
    run(300);
    csr.inj_arm = 1'b0;
    if (n_issued != issued0)
      fail($sformatf("control-field injection: %0d groups issued from a failing tile",
                     n_issued - issued0));
    if (idle !== 1'b0) fail("control-field injection: o_idle high with the tile held");
    tq_check_report("control-field injection", ERR_FIFO_CTRL, entry);
    if (n_inj_done - inj0 != 1)
      fail($sformatf("control-field injection: %0d o_inj_done pulses", n_inj_done - inj0));
    flush_req = 1'b1;
    run(2);
    allow_err = 1'b0;
  end
  run_jobs(200);
  report("tqpar");
  require(n_pois_tiles > 0, "a clean tile with non-zeros poisoned by a data-field injection");
  $display("tqpar: %0d rounds, %0d clean tiles poisoned by the data-field injection", rounds,
           n_pois_tiles);
endtask
