// ri_tb_dma_t_conc: test conc. Random load tasks on the load port and random store tasks
// on the store port at the same time (random sizes, alignments, strides, 4 KiB
// crossings), with read reordering and interleaving, R gaps, AR/AW/W and scratchpad
// backpressure, random B latency and order. Every task is checked byte-exact against
// the memory models, with its own port's done pulse, result class and poison count.
// Checks that the two ports were active together and R and W beats moved in one cycle.

// n_ld load tasks and n_st store tasks, each port its own sequence, both at once
task automatic conc_round(input int unsigned n_ld, input int unsigned n_st,
                          input int unsigned max_row);
  fork
    begin
      dma_task_t t;
      for (int unsigned i = 0; i < n_ld; i++) begin
        t = gen_task(1'b0, max_row);
        run_task(t);
      end
    end
    begin
      dma_task_t t;
      for (int unsigned i = 0; i < n_st; i++) begin
        t = gen_task(1'b1, max_row);
        if (p_spm_src_pois != 0) poison_spm_source(t, p_spm_src_pois);
        run_task(t);
      end
    end
  join
endtask

task automatic t_conc();
  conc_split = 1'b1;
  salt       = $urandom();
  repeat (4) conc_round(6, 6, max_row_cfg);
  p_spm_wr  = 40;
  p_spm_rd  = 40;
  p_rgap    = 40;
  p_wready  = 50;
  lat_max   = 150;
  b_lat_max = 150;
  repeat (3) conc_round(5, 5, max_row_cfg);
  p_spm_wr  = 100;
  p_spm_rd  = 100;
  p_rgap    = 0;
  p_wready  = 100;
  p_arready = 100;
  p_awready = 100;
  conc_round(4, 4, 4 * max_row_cfg);
  if (reorders == 0 || interleaves == 0) fail("responder never reordered or interleaved");
  if (n_both_cyc < 1000) fail($sformatf("both ports active in only %0d cycles", n_both_cyc));
  if (n_rw_cyc == 0) fail("no cycle with both an R and a W handshake");
endtask
