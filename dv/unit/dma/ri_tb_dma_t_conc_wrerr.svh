// ri_tb_dma_t_conc_wrerr: test conc_wrerr. Stores answered with SLVERR on some bursts
// while clean loads run on the load port. A store with an error response ends with
// ERR_WR_BUS; each load must end with ERR_NONE and no poisoned lane. Checks that write
// errors were reported while a load task was active.

task automatic t_conc_wrerr();
  conc_split = 1'b1;
  allow_err  = 1'b1;
  salt       = $urandom();
  p_rerr     = 0;
  p_rpoison  = 0;
  p_berr     = 400;
  repeat (4) conc_round(6, 6, max_row_cfg);
  p_berr = 0;
  if (n_wr_err_in_load == 0) fail("no write error was reported while a load was active");
  if (n_err_evt[0] != 0) fail($sformatf("%0d read error reports on clean loads", n_err_evt[0]));
  if (n_pois_lane_wr[0] != 0) fail($sformatf("%0d poisoned load lanes", n_pois_lane_wr[0]));
  $display("conc_wrerr: %0d write error reports during a load", n_wr_err_in_load);
endtask
