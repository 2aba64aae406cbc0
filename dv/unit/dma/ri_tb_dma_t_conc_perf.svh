// ri_tb_dma_t_conc_perf: test conc_perf. A long load (16-beat reads, fixed 200-cycle
// read latency) and a long store run together with no backpressure. Over the cycles in
// which both stream (first to last beat of each, intersected), R and W must each be busy
// at least 85% of the cycles at Vision-inference (the requirement's read figure, which
// the DMA chapter applies to each channel of a load and store running together).
// Sensor-hub is reported only: its 4 outstanding reads and 2 writes bound both channels
// by specification. Prints PERF dma_conc_read_busy and dma_conc_write_busy.

task automatic t_conc_perf();
  dma_task_t   tl;
  dma_task_t   ts;
  int unsigned beats;
  int unsigned lo;
  int unsigned hi;
  int unsigned nr;
  int unsigned nw;
  real         busy_r;
  real         busy_w;
  lat_min   = 200;
  lat_max   = 200;
  p_arready = 100;
  p_awready = 100;
  p_wready  = 100;
  p_rgap    = 0;
  p_spm_wr  = 100;
  p_spm_rd  = 100;
  beats     = (NBY == 32) ? 1024 : 512;  // per row; two rows each
  tl                  = '0;
  tl.dir              = 1'b0;
  tl.ext_addr         = 40'h20_0000_0000;
  tl.spm_addr         = '0;
  tl.row_bytes        = 16'(beats * NBY);
  tl.rows             = 16'd2;
  tl.planes           = 16'd1;
  tl.ext_row_stride   = 32'(beats * NBY);
  tl.ext_plane_stride = 32'(2 * beats * NBY);
  tl.spm_row_stride   = SPM_AW'(beats * NBY);
  tl.spm_plane_stride = SPM_AW'(2 * beats * NBY);
  ts                  = tl;
  ts.dir              = 1'b1;
  ts.ext_addr         = 40'h30_0000_0000;
  ts.spm_addr         = SPM_AW'(CFG.SPM_BYTES / 2);
  r_hs_cyc.delete();
  w_hs_cyc.delete();
  perf_on = 1'b1;
  fork
    start_task(tl);
    start_task(ts);
  join
  wait_done(0);
  wait_done(1);
  perf_on = 1'b0;
  if (r_hs_cyc.size() != 2 * beats || w_hs_cyc.size() != 2 * beats) begin
    fail($sformatf("conc_perf: %0d R and %0d W beats for %0d each", r_hs_cyc.size(),
                   w_hs_cyc.size(), 2 * beats));
    return;
  end
  lo = (r_hs_cyc[0] > w_hs_cyc[0]) ? r_hs_cyc[0] : w_hs_cyc[0];
  hi = (r_hs_cyc[$] < w_hs_cyc[$]) ? r_hs_cyc[$] : w_hs_cyc[$];
  nr = 0;
  nw = 0;
  foreach (r_hs_cyc[i]) if (r_hs_cyc[i] >= lo && r_hs_cyc[i] <= hi) nr++;
  foreach (w_hs_cyc[i]) if (w_hs_cyc[i] >= lo && w_hs_cyc[i] <= hi) nw++;
  if (hi <= lo + 200) begin
    fail($sformatf("conc_perf: the two streams overlap in only %0d cycles", hi - lo));
    return;
  end
  busy_r = 100.0 * real'(nr) / real'(hi - lo + 1);
  busy_w = 100.0 * real'(nw) / real'(hi - lo + 1);
  $display("PERF dma_conc_read_busy=%0.1f%% target=85%% (make test: dma_conc_perf_%s)", busy_r,
           NBY == 32 ? "vis" : "sen");
  $display("PERF dma_conc_write_busy=%0.1f%% target=85%% (make test: dma_conc_perf_%s)", busy_w,
           NBY == 32 ? "vis" : "sen");
  $display("conc_perf: both stream in cycles %0d..%0d: %0d R beats, %0d W beats", lo, hi, nr, nw);
  if (NBY == 32 && busy_r < 85.0) fail($sformatf("conc_perf: R busy %0.1f%% below 85%%", busy_r));
  if (NBY == 32 && busy_w < 85.0) fail($sformatf("conc_perf: W busy %0.1f%% below 85%%", busy_w));
endtask
