// ri_tb_dma_t_conc_done: test conc_done. A one-row load and a one-row store of two
// beats' length (random alignment), the store started 0..79 cycles after the load, with
// fixed read latency and no backpressure, so that their done pulses move past each
// other; both are checked at every offset and at least one offset must make the two
// ports pulse done in the same cycle.

task automatic t_conc_done();
  dma_task_t tl;
  dma_task_t ts;
  conc_split = 1'b1;
  lat_min    = 20;
  lat_max    = 20;
  p_arready  = 100;
  p_awready  = 100;
  p_wready   = 100;
  p_rgap     = 0;
  p_spm_rd   = 100;
  p_spm_wr   = 100;
  b_lat_max  = 1;
  for (int d = 0; d < 80; d++) begin
    tl           = gen_task(1'b0, NBY);
    tl.row_bytes = 16'(2 * NBY);
    tl.rows      = 16'd1;
    tl.planes    = 16'd1;
    ts           = gen_task(1'b1, NBY);
    ts.row_bytes = 16'(2 * NBY);
    ts.rows      = 16'd1;
    ts.planes    = 16'd1;
    fork
      start_task(tl);
      begin
        repeat (d) @(posedge clk);
        start_task(ts);
      end
    join
    wait_done(0);
    wait_done(1);
    repeat (3) @(posedge clk);
  end
  if (n_same_done == 0) fail("the two ports never pulsed done in the same cycle");
  $display("conc_done: %0d offsets with both done pulses in one cycle", n_same_done);
endtask
