// t_reset: synchronous reset in mid-traffic, one to four cycles long, at random times
// (groups in every stage, open groups, held bundles). Outputs due after the first reset
// cycle must not appear; after the reset the stream starts again and must group and
// issue from a clean state. Ends with a clean run.
task automatic t_reset();
  watchdog = 1500000;
  gen.pat_mode = PM_MIXED;
  gap_pct = 20;
  long_gap_pm = 4;
  for (int unsigned k = 0; k < 200; k++) begin
    jobs_left = 1000000;
    run($urandom_range(5, 600));
    if ($urandom_range(0, 3) == 0) gap_left = $urandom_range(5, 30);
    if ($urandom_range(0, 1) == 0) run($urandom_range(1, 4));
    do_reset($urandom_range(1, 4));
  end
  jobs_left = 0;
  do_reset(2);
  run_jobs(200);
  report("reset");
  require(n_reset >= 200 && n_dropped > 0, "resets with groups in flight");
  require(n_issued > 5000, "traffic between the resets");
endtask
