// t_starve: every port requests bank 0 in every cycle it is idle (reads, full and partial
// writes, so read-modify-writes keep the bank busy), with starve_limit 2, then 0, then
// 60. Every wait is checked against the documented bound (starve_limit + 35, with the
// largest limit in force); the longest wait of each port is printed.
task automatic t_starve();
  int unsigned limits[3] = '{2, 0, 60};
  hammer    = 1'b1;
  win_words = 8;
  for (int unsigned i = 0; i < win_words; i++) dq[i%P].push_back(wr_req((i * NB) % WORDS,
                                                                     rand_word(), '1, '0));
  drain();
  gen_wr      = 50;
  gen_partial = 50;
  for (int p = 0; p < P; p++) gen_act[p] = 100;
  foreach (limits[k]) begin
    clear_waits();
    set_limit(limits[k]);
    gen_on = 1'b1;
    run(3000);
    gen_on = 1'b0;
    drain();
    report_waits("starve");
    for (int p = 0; p < P; p++) if (max_wait[p] == 0 && n_rd[p] + n_wr[p] == 0)
      fail($sformatf("port %0d never served", p));
  end
endtask
