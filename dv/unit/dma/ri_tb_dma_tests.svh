// ri_tb_dma_tests: the tests of ri_tb_dma.
//   load    random 3-D loads, random alignments, random latency and reordering, R gaps,
//           scratchpad write backpressure
//   store   random 3-D stores, scratchpad read backpressure, W backpressure, random B
//           latency and order
//   mixed   loads and stores alternating, long rows (several bursts, 4 KiB crossings)
//   poison  loads with RPOISON lanes, loads with SLVERR/DECERR beats, stores from poisoned
//           scratchpad lanes, stores answered with SLVERR: exact lane marks, result class,
//           poison count, o_err reports
//   perf    16-beat loads against a fixed 200-cycle read latency, no backpressure:
//           prints PERF dma_read_busy=<x>% target=85%; fails below the target at
//           Vision-inference (the requirement's configuration); Sensor-hub is reported
//           only (its 4 outstanding reads bound it near 30% by specification)

int unsigned max_row_cfg = (NBY == 32) ? 1200 : 400;

task automatic random_tasks(input int unsigned n, input int dir, input int unsigned max_row);
  dma_task_t t;
  for (int unsigned i = 0; i < n; i++) begin
    t    = gen_task((dir < 0) ? 1'($urandom_range(0, 1)) : 1'(dir), max_row);
    salt = $urandom();
    run_task(t);
  end
endtask

task automatic poison_spm_source(input dma_task_t t, input int unsigned pm);
  int unsigned s;
  for (int p = 0; p < int'(t.planes); p++)
    for (int r = 0; r < int'(t.rows); r++)
      for (int c = 0; c < int'(t.row_bytes); c += 8) begin
        s = int'(t.spm_addr) + p * int'(t.spm_plane_stride) + r * int'(t.spm_row_stride) + c;
        spm_pois[s>>3] = ($urandom_range(0, 999) < pm);
      end
endtask

task automatic t_load();
  random_tasks(25, 0, max_row_cfg);
  p_spm_wr = 40;
  p_rgap   = 40;
  lat_max  = 150;
  random_tasks(15, 0, max_row_cfg);
  p_spm_wr  = 100;
  p_rgap    = 0;
  p_arready = 100;
  random_tasks(10, 0, 4 * max_row_cfg);
  if (reorders == 0 || interleaves == 0) fail("responder never reordered or interleaved");
endtask

task automatic t_store();
  random_tasks(25, 1, max_row_cfg);
  p_spm_rd  = 40;
  p_wready  = 50;
  b_lat_max = 150;
  random_tasks(15, 1, max_row_cfg);
  p_spm_rd  = 100;
  p_wready  = 100;
  p_awready = 100;
  random_tasks(10, 1, 4 * max_row_cfg);
endtask

task automatic t_mixed();
  random_tasks(40, -1, 2 * max_row_cfg);
endtask

task automatic t_poison();
  dma_task_t t;
  allow_err = 1'b1;
  // RPOISON lanes only
  p_rpoison = 150;
  p_rerr    = 0;
  random_tasks(12, 0, max_row_cfg);
  // SLVERR / DECERR beats only
  p_rpoison = 0;
  p_rerr    = 200;
  random_tasks(12, 0, max_row_cfg);
  p_rerr = 0;
  // stores from poisoned scratchpad lanes
  for (int i = 0; i < 12; i++) begin
    t = gen_task(1'b1, max_row_cfg);
    poison_spm_source(t, 250);
    run_task(t);
  end
  // stores answered with SLVERR
  p_berr = 400;
  for (int i = 0; i < 8; i++) begin
    t    = gen_task(1'b1, max_row_cfg);
    salt = $urandom();
    run_task(t);
  end
  p_berr = 0;
  if (n_pois_lane_wr[0] == 0 || n_pois_lane_wr[1] == 0) fail("no poisoned lane was written");
  if (n_err_evt[0] == 0 || n_err_evt[1] == 0) fail("no o_err report");
  $display("poison: %0d / %0d poisoned lane writes, %0d / %0d error reports (load / store)",
           n_pois_lane_wr[0], n_pois_lane_wr[1], n_err_evt[0], n_err_evt[1]);
endtask

task automatic t_perf();
  dma_task_t   t;
  int unsigned beats;
  real         busy;
  real         busy_total;
  lat_min            = 200;
  lat_max            = 200;
  p_arready          = 100;
  p_rgap             = 0;
  p_spm_wr           = 100;
  beats              = (NBY == 32) ? 1024 : 512;  // per row; two rows
  t                  = '0;
  t.dir              = 1'b0;
  t.ext_addr         = 40'h20_0000_0000;
  t.spm_addr         = '0;
  t.row_bytes        = 16'(beats * NBY);
  t.rows             = 16'd2;
  t.planes           = 16'd1;
  t.ext_row_stride   = 32'(beats * NBY);
  t.ext_plane_stride = 32'(2 * beats * NBY);
  t.spm_row_stride   = SPM_AW'(beats * NBY);
  t.spm_plane_stride = SPM_AW'(2 * beats * NBY);
  perf_on            = 1'b1;
  run_task(t);
  perf_on = 1'b0;
  // busy fraction of the R channel while data flows (first to last beat), and over the
  // whole transfer including the first 200-cycle latency
  busy = (perf_last > perf_first_r) ?
      100.0 * real'(perf_busy) / real'(perf_last - perf_first_r + 1) : 0.0;
  busy_total = (perf_last > perf_first) ?
      100.0 * real'(perf_busy) / real'(perf_last - perf_first + 1) : 0.0;
  $display("PERF dma_read_busy=%0.1f%% target=85%% (make test: dma_perf_%s)", busy,
           NBY == 32 ? "vis" : "sen");
  $display("PERF dma_read_busy_incl_first_latency=%0.1f%% (make test: dma_perf_%s)", busy_total,
           NBY == 32 ? "vis" : "sen");
  $display(
      "perf: %0d beats; first AR cycle %0d, first R %0d, last R %0d; %0d reads outstanding at most",
      perf_busy, perf_first, perf_first_r, perf_last, rd_out_max);
  if (NBY == 32 && busy < 85.0) fail($sformatf("perf: R busy %0.1f%% below 85%%", busy));
  if (perf_busy != 2 * beats) fail($sformatf("perf: %0d R beats for %0d", perf_busy, 2 * beats));
endtask
