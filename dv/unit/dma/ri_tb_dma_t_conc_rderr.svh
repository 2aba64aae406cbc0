// ri_tb_dma_t_conc_rderr: test conc_rderr. Loads with SLVERR/DECERR beats, then loads
// with RPOISON lanes, while clean stores run on the store port. Each load ends with a
// read error class and its own poison count; each store must end with ERR_NONE and a
// poison count of zero (only the load's result carries the load's errors). Checks that
// read errors were reported while a store task was active.

task automatic t_conc_rderr();
  conc_split = 1'b1;
  allow_err  = 1'b1;
  spm_pois.delete();  // store sources clean: no store lane may leave poisoned
  salt      = $urandom();
  p_rerr    = 200;
  p_rpoison = 0;
  repeat (3) conc_round(6, 6, max_row_cfg);
  salt      = $urandom();
  p_rerr    = 0;
  p_rpoison = 150;
  repeat (3) conc_round(6, 6, max_row_cfg);
  p_rpoison = 0;
  if (n_rd_err_in_store == 0) fail("no read error was reported while a store was active");
  if (n_pois_lane_wr[1] != 0) fail($sformatf("%0d poisoned store lanes", n_pois_lane_wr[1]));
  if (n_pois_lane_wr[0] == 0) fail("no poisoned lane was loaded");
  $display("conc_rderr: %0d read error reports during a store, %0d poisoned load lanes",
           n_rd_err_in_store, n_pois_lane_wr[0]);
endtask
