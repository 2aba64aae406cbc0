// ri_tb_dma_t_latency: test latency. The DMA engine's part of the latency after a failed
// command (command-processor chapter, "Latency after a failed command"): an abort while
// reads are outstanding, o_idle at most 3 cycles after the last outstanding response
// (R or B), and ARVALID of the next load at most 6 cycles after its task is offered
// (offered the cycle after the abort falls, when its port is ready). Round 0 aborts a
// load alone, round 1 a load and a store together.

task automatic t_latency();
  dma_task_t   tl;
  dma_task_t   ts;
  int unsigned last_rsp;
  int unsigned idle_cyc;
  int unsigned ar_cyc;
  conc_split = 1'b1;
  lat_min    = 60;
  lat_max    = 90;
  p_arready  = 100;
  p_awready  = 100;
  p_wready   = 100;
  p_rgap     = 0;
  p_spm_wr   = 100;
  p_spm_rd   = 100;
  for (int round = 0; round < 2; round++) begin
    tl           = gen_task(1'b0, 4 * max_row_cfg);
    tl.row_bytes = 16'(4 * max_row_cfg);
    tl.rows      = 16'd1;
    tl.planes    = 16'd1;
    tl.spm_addr  = '0;
    if (round == 0) begin
      start_task(tl);
    end else begin
      ts           = gen_task(1'b1, 4 * max_row_cfg);
      ts.row_bytes = 16'(4 * max_row_cfg);
      ts.rows      = 16'd1;
      ts.planes    = 16'd1;
      ts.spm_addr  = SPM_AW'(CFG.SPM_BYTES / 2);
      fork
        start_task(tl);
        start_task(ts);
      join
    end
    repeat (100) @(posedge clk);
    @(negedge clk);
    if (rd_out == 0) fail("latency: no read outstanding at the abort");
    task_aborted[0] = task_active[0];
    task_aborted[1] = task_active[1];
    abort           = 1'b1;
    #2;
    while (idle !== 1'b1) begin
      @(negedge clk);
      #2;
    end
    idle_cyc = cyc;
    last_rsp = (last_r_cyc > last_b_cyc) ? last_r_cyc : last_b_cyc;
    $display("PERF dma_idle_after_last_response=%0d target=3 (make test: dma_latency_%s)",
             idle_cyc - last_rsp, NBY == 32 ? "vis" : "sen");
    if (idle_cyc - last_rsp > 3)
      fail($sformatf("latency: o_idle %0d cycles after the last response", idle_cyc - last_rsp));
    @(negedge clk);
    abort = 1'b0;
    tl    = gen_task(1'b0, max_row_cfg);
    start_task(tl);
    if (task_cycles[0] != offer_cyc[0]) fail("latency: load port not ready after the abort");
    ar_cyc = cyc;
    #2;
    while (arvalid !== 1'b1 && cyc - ar_cyc < 100) begin
      @(negedge clk);
      #2;
    end
    $display("PERF dma_arvalid_after_offer=%0d target=6 (make test: dma_latency_%s)",
             cyc - offer_cyc[0], NBY == 32 ? "vis" : "sen");
    if (cyc - offer_cyc[0] > 6)
      fail($sformatf("latency: ARVALID %0d cycles after the task offer", cyc - offer_cyc[0]));
    wait_done(0);
    repeat (3) @(posedge clk);
  end
endtask
