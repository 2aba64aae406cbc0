// ri_tb_dma_t_conc_done: test conc_done. A one-row load and a one-row store of two
// beats' length (random alignment) with fixed read latency and no backpressure, one of
// them started d cycles after the other. After each pair the offset moves by the
// distance between the two done pulses, so the pulses are steered into one cycle
// (the responder's random R and B timing moves them by a few cycles). Both tasks are
// checked at every offset; the test needs three pairs whose done pulses fell in the
// same cycle, within 200 pairs.

task automatic t_conc_done();
  dma_task_t tl;
  dma_task_t ts;
  int        d;  // > 0: the store starts d cycles after the load; < 0: the reverse
  int        diff;
  int unsigned pairs;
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
  d          = 0;
  pairs      = 0;
  while (n_same_done < 3 && pairs < 200) begin
    tl           = gen_task(1'b0, NBY);
    tl.row_bytes = 16'(2 * NBY);
    tl.rows      = 16'd1;
    tl.planes    = 16'd1;
    ts           = gen_task(1'b1, NBY);
    ts.row_bytes = 16'(2 * NBY);
    ts.rows      = 16'd1;
    ts.planes    = 16'd1;
    fork
      begin
        repeat ((d < 0) ? -d : 0) @(posedge clk);
        start_task(tl);
      end
      begin
        repeat ((d > 0) ? d : 0) @(posedge clk);
        start_task(ts);
      end
    join
    wait_done(0);
    wait_done(1);
    pairs++;
    diff = int'(done_cyc[0]) - int'(done_cyc[1]);
    d    = d + diff;
    if (d > 200) d = 200;
    if (d < -200) d = -200;
    repeat (3) @(posedge clk);
  end
  if (n_same_done < 3)
    fail($sformatf("the two ports pulsed done in the same cycle %0d times in %0d pairs",
                   n_same_done, pairs));
  $display("conc_done: %0d pairs with both done pulses in one cycle, of %0d", n_same_done,
           pairs);
endtask
