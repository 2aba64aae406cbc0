// ri_tb_dma_t_conc_abort: test conc_abort. A long load and a long store are started
// together and i_abort is raised after a random delay while both are in flight, then
// held until o_idle (the command processor's protocol). Checks: every byte written
// before the abort is correct (the models), no AR or AW handshake after the abort other
// than one already in the output register, both ports pulse done exactly once, and at
// o_idle no read or write burst is outstanding, every W beat of an issued AW was sent
// and every response was taken. Then a random round on both ports checks that the paths
// were left empty.

// a long task of four rows, at least several hundred beats, in its port's region
function automatic dma_task_t long_task(input bit dir);
  dma_task_t t;
  t                  = gen_task(dir, max_row_cfg);
  t.row_bytes        = 16'(4 * max_row_cfg - $urandom_range(0, NBY - 1));
  t.rows             = 16'd4;
  t.planes           = 16'd1;
  t.ext_row_stride   = 32'(t.row_bytes) + 32'($urandom_range(0, 64));
  t.ext_plane_stride = 32'(4) * t.ext_row_stride;
  t.spm_row_stride   = SPM_AW'(t.row_bytes) + SPM_AW'($urandom_range(0, 64));
  t.spm_plane_stride = SPM_AW'(4) * t.spm_row_stride;
  t.spm_addr         = SPM_AW'((dir ? CFG.SPM_BYTES / 2 : 0) + $urandom_range(0, 255));
  return t;
endfunction

task automatic t_conc_abort();
  dma_task_t   tl;
  dma_task_t   ts;
  int unsigned ar0;
  int unsigned aw0;
  int unsigned n_both;
  conc_split = 1'b1;
  salt       = $urandom();
  n_both     = 0;
  for (int i = 0; i < 10; i++) begin
    tl      = long_task(1'b0);
    ts      = long_task(1'b1);
    lat_max = (i % 2 == 0) ? 60 : 200;
    fork
      start_task(tl);
      start_task(ts);
    join
    repeat ($urandom_range(5, 400)) @(posedge clk);
    @(negedge clk);
    if (task_active[0] && task_active[1] && rd_out != 0) n_both++;
    task_aborted[0] = task_active[0];
    task_aborted[1] = task_active[1];
    ar0             = n_ar_abort;
    aw0             = n_aw_abort;
    abort           = 1'b1;
    #2;
    while (idle !== 1'b1) begin
      @(negedge clk);
      #2;
    end
    if (task_active[0] || task_active[1]) fail("o_idle before both ports pulsed done");
    if (rd_out != 0 || rb_q.size() != 0)
      fail($sformatf("o_idle with %0d reads outstanding", rd_out));
    if (wr_out != 0 || aw_q.size() != 0 || b_q.size() != 0)
      fail($sformatf("o_idle with %0d writes outstanding, %0d awaiting W", wr_out, aw_q.size()));
    if (srsp_q.size() != 0) fail("o_idle with a scratchpad read in flight");
    if (n_ar_abort - ar0 > 1) fail($sformatf("%0d AR handshakes under abort", n_ar_abort - ar0));
    if (n_aw_abort - aw0 > 1) fail($sformatf("%0d AW handshakes under abort", n_aw_abort - aw0));
    // the command processor lowers the abort the cycle after it sees o_idle
    @(negedge clk);
    abort = 1'b0;
    repeat (3) @(posedge clk);
  end
  if (n_both < 5) fail($sformatf("only %0d aborts hit both ports with reads in flight", n_both));
  lat_max = 60;
  repeat (2) conc_round(4, 4, max_row_cfg);
  $display("conc_abort: %0d of 10 aborts with both ports in flight", n_both);
endtask
