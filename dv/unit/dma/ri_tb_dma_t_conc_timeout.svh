// ri_tb_dma_t_conc_timeout: test conc_timeout. Loads and stores run together with the
// read and write watchdogs at 600 cycles. First a few read bursts (chosen by address)
// return 1500 cycles late while every store response is on time; then a few write
// bursts are answered 1500 cycles late while every read is on time. Every other
// response comes within the limit (the responder's latency and the R and W channel
// queues, at most the reorder buffer or the outstanding writes: a few hundred cycles).
// A task with a late burst must end with ERR_TIMEOUT, every other task with ERR_NONE,
// so a timeout on one port never reaches the other port's (clean) task. Checks that
// each port timed out while a task of the other port was active (each phase runs three
// rounds, and up to eight until that has happened).

task automatic t_conc_timeout();
  conc_split        = 1'b1;
  allow_err         = 1'b1;
  salt              = $urandom();
  csr.wdog_rd_limit = 32'd600;
  csr.wdog_wr_limit = 32'd600;
  p_arready         = 100;
  p_awready         = 100;
  p_wready          = 100;
  long_lat          = 1500;
  p_long_rd         = 80;
  p_long_wr         = 0;
  // at least three rounds per phase, more (up to eight) until the phase's timeout has
  // happened while a task of the other port was active
  for (int r = 0; r < 8 && (r < 3 || n_to_in_other[0] == 0); r++) conc_round(4, 8, max_row_cfg);
  p_long_rd = 0;
  p_long_wr = 80;
  for (int r = 0; r < 8 && (r < 3 || n_to_in_other[1] == 0); r++) conc_round(8, 4, max_row_cfg);
  p_long_wr         = 0;
  csr.wdog_rd_limit = 32'd0;
  csr.wdog_wr_limit = 32'd0;
  if (n_to_in_other[0] == 0 || n_to_in_other[1] == 0)
    fail($sformatf("timeouts during the other port's task: %0d load, %0d store",
                   n_to_in_other[0], n_to_in_other[1]));
  $display("conc_timeout: %0d / %0d load / store timeouts, %0d / %0d during the other's task",
           n_to_evt[0], n_to_evt[1], n_to_in_other[0], n_to_in_other[1]);
endtask
