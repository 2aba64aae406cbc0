// t_prio: ports request bank 0 at random (reads and full writes only, so the bank never
// holds a read-modify-write and no write-back runs). Every cycle with a request, the
// grant must go to the highest fixed-priority requester unless a requester has waited
// starve_limit cycles (modelled from the observed waits), in which case it must go to a
// promoted one. Limits 255 (nearly pure fixed priority), 5 and 0 (pure round-robin).
task automatic t_prio();
  int unsigned limits[3] = '{255, 5, 0};
  hammer     = 1'b1;
  no_partial = 1'b1;
  win_words  = 8;
  for (int unsigned i = 0; i < win_words; i++) dq[i%P].push_back(wr_req((i * NB) % WORDS,
                                                                     rand_word(), '1, '0));
  drain();
  gen_wr = 40;
  foreach (limits[k]) begin
    clear_waits();
    set_limit(limits[k]);
    for (int p = 0; p < P; p++) gen_act[p] = $urandom_range(5, 40);
    prio_check = 1'b1;
    gen_on     = 1'b1;
    run(3000);
    gen_on = 1'b0;
    drain();
    prio_check = 1'b0;
    report_waits("prio");
  end
  $display("prio: %0d arbitration cycles checked, %0d with a promoted requester",
           prio_checked, prio_promoted);
  if (prio_checked < 3000) fail("too few arbitration cycles checked");
  if (prio_promoted == 0) fail("no promotion seen");
endtask
