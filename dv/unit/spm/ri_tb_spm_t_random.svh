// t_random: every port issues random reads and full, partial and empty writes with
// poison over a window of four words per bank (bank conflicts and same-word hazards on
// every cycle), first with even activity, then with random per-port activity. With
// with_ce, every write carries a single-bit injection: reads must still return exact
// data, corrections must be counted and no uncorrectable report may appear.
task automatic t_random(input bit with_ce);
  int unsigned ce0;
  win_words = 4 * NB;
  win_base  = $urandom_range(0, WORDS - win_words);
  set_limit($urandom_range(2, 16));
  init_words(win_base, win_words);
  if (with_ce) begin
    allow_ce           = 1'b1;
    csr.inj_target     = INJ_SPM;
    csr.inj_every      = 1'b1;
    csr.inj_mask       = '0;
    csr.inj_mask[$urandom_range(0, 63)] = 1'b1;
    csr.inj_arm        = 1'b1;
  end
  gen_on = 1'b1;
  run(4000);
  for (int p = 0; p < P; p++) gen_act[p] = $urandom_range(10, 100);
  gen_partial = 60;
  run(4000);
  gen_on = 1'b0;
  drain();
  csr.inj_arm = 1'b0;
  run(20);
  // read every word of the window back through one port
  ce0 = ce_cnt;
  for (int unsigned i = 0; i < win_words; i++) dq[i%P].push_back(rd_req(win_base + i));
  drain();
  for (int p = 0; p < P; p++)
    if (n_rd[p] < 50 || n_wr[p] < 50)
      fail($sformatf("port %0d served only %0d reads, %0d writes", p, n_rd[p], n_wr[p]));
  if (with_ce && ce_cnt == 0) fail("no corrected read counted under single-bit injection");
  if (with_ce && inj_done_cnt == 0) fail("o_inj_done never pulsed");
  if (err_cnt != 0) fail($sformatf("%0d uncorrectable reports", err_cnt));
  report_waits("random");
  $display("random: %0d corrected reads counted, %0d injections", ce_cnt, inj_done_cnt);
endtask
