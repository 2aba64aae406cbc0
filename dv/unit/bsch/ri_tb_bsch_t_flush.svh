// t_flush: i_flush in mid-traffic, at random times and in chosen situations: a group at
// the select output (t0), at the MAC output, at the accumulator output, an open group
// partly filled while the decoder is late. Nothing queued before the flush may appear
// after it (outputs due after the flush cycle are dropped from the expected queues), the
// window flags drop, and the next stream must group and issue from a clean state. Some
// flushes are followed by a quiet spell in which o_idle must rise. Ends with a clean run.
task automatic t_flush();
  int unsigned kind;
  int unsigned guard;
  int unsigned quiet;
  watchdog = 1500000;
  gen.pat_mode = PM_MIXED;
  gap_pct = 20;
  long_gap_pm = 4;
  for (int unsigned k = 0; k < 400; k++) begin
    jobs_left = 1000000;
    run($urandom_range(5, 400));
    kind = $urandom_range(0, 4);
    guard = 0;
    // wait for the chosen situation, sampled just after the clock edge
    if (kind == 4) gap_left = $urandom_range(5, 30);
    while (guard < 200 && kind != 0) begin
      #1;
      if (kind == 1 && sel_valid === 1'b1) break;
      if (kind == 2 && mac_valid === 1'b1) break;
      if (kind == 3 && acc_valid === 1'b1) break;
      if (kind == 4 && gap_left > 1) break;
      @(posedge clk);
      guard++;
    end
    flush_req = 1'b1;
    run(1);
    if ($urandom_range(0, 2) == 0) begin
      // quiet spell: no new tiles; the scheduler must go idle
      jobs_left = 0;
      quiet = 0;
      while (quiet < 40 && idle !== 1'b1) begin
        run(1);
        quiet++;
      end
      if (idle !== 1'b1) fail("o_idle not high 40 cycles after a flush without traffic");
      run($urandom_range(0, 20));
    end
  end
  jobs_left = 0;
  flush_req = 1'b1;
  run(2);
  run_jobs(200);
  report("flush");
  require(n_flush >= 400 && n_dropped > 0, "flushes with groups in flight");
  require(n_issued > 5000, "traffic between the flushes");
endtask
