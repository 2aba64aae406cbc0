// ri_tb_dma_t_conc_poison: test conc_poison. Loads with RPOISON lanes and SLVERR/DECERR
// beats run together with stores from poisoned scratchpad lanes. Each task's poison
// count must lie between its own poisoned destination lanes and its own poisoned lane
// writes (the lanes of the other port never count), each lane mark is exact, and each
// result class is its own path's. Checks that poisoned lanes of each port were written
// while the other port's task was active.

task automatic t_conc_poison();
  conc_split     = 1'b1;
  allow_err      = 1'b1;
  salt           = $urandom();
  p_rpoison      = 100;
  p_rerr         = 100;
  p_spm_src_pois = 250;
  repeat (4) conc_round(6, 6, max_row_cfg);
  p_rpoison      = 0;
  p_rerr         = 0;
  p_spm_src_pois = 0;
  if (n_ld_pois_in_store == 0 || n_st_pois_in_load == 0)
    fail($sformatf("poisoned lanes during the other port's task: %0d load, %0d store",
                   n_ld_pois_in_store, n_st_pois_in_load));
  $display("conc_poison: %0d poisoned load lanes during a store, %0d store lanes during a load",
           n_ld_pois_in_store, n_st_pois_in_load);
endtask
