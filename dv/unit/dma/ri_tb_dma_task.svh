// ri_tb_dma_task: task generation, issue and end-of-task checks of ri_tb_dma.

bit dst_seen[logic [AXI_AW-1:0]];  // destination bytes written by the task
bit allow_err;
int unsigned p_berr;  // per mille of write bursts answered SLVERR
bit task_b_err;
int unsigned pois_wr_at_start;
int unsigned err_evt_at_start;
int unsigned exp_pois_lanes;
bit cls_ok[16];  // acceptable result classes of the task
int unsigned task_cycles;

task automatic tb_reset_state();
  cyc               = 0;
  errors            = 0;
  first_error       = "";
  csr               = '0;
  csr.drain_limit   = 32'd100000;
  task_valid        = 1'b0;
  task_in           = '0;
  abort             = 1'b0;
  arready           = 1'b0;
  awready           = 1'b0;
  wready            = 1'b0;
  rvalid            = 1'b0;
  rid               = '0;
  rdata             = '0;
  rresp             = '0;
  rlast             = 1'b0;
  rpoison           = '0;
  bvalid            = 1'b0;
  bid               = '0;
  bresp             = '0;
  spm_rd_ready      = 1'b0;
  spm_wr_ready      = 1'b0;
  spm_rd_rsp_valid  = 1'b0;
  spm_rd_rsp_data   = '0;
  spm_rd_rsp_poison = '0;
  rd_out            = 0;
  wr_out            = 0;
  rd_out_max        = 0;
  wr_out_max        = 0;
  foreach (rd_out_id[i]) rd_out_id[i] = 0;
  n_ar           = 0;
  n_aw           = 0;
  n_rbeats       = 0;
  n_wbeats       = 0;
  n_b            = 0;
  n_done         = 0;
  n_err_evt      = 0;
  n_spm_wr       = 0;
  n_pois_lane_wr = 0;
  interleaves    = 0;
  reorders       = 0;
  last_rid       = '0;
  r_hold         = 1'b0;
  r_idx          = 0;
  b_hold         = 1'b0;
  b_idx          = 0;
  lat_min        = 2;
  lat_max        = 60;
  p_arready      = 70;
  p_awready      = 70;
  p_wready       = 80;
  p_rgap         = 15;
  p_spm_rd       = 80;
  p_spm_wr       = 80;
  p_rpoison      = 0;
  p_rerr         = 0;
  p_berr         = 0;
  salt           = 1;
  b_lat_max      = 40;
  task_active    = 1'b0;
  task_no        = 0;
  allow_err      = 1'b0;
  task_b_err     = 1'b0;
  perf_on        = 1'b0;
  perf_busy      = 0;
  perf_first     = 0;
  perf_first_r   = 0;
  perf_last      = 0;
  ar_wait        = 1'b0;
  aw_wait        = 1'b0;
  w_wait         = 1'b0;
  sw_wait        = 1'b0;
  sr_wait        = 1'b0;
endtask

// random 3-D task; sizes bounded by max_row
function automatic dma_task_t gen_task(input bit dir, input int unsigned max_row);
  dma_task_t   t;
  int unsigned ext_ext;
  int unsigned spm_ext;
  int unsigned k;
  t = '0;
  t.dir = dir;
  k = $urandom_range(0, 3);
  t.row_bytes = 16'((k == 0) ? $urandom_range(1, 16) : (k == 1) ? $urandom_range(1, 3 * NBY) :
                    $urandom_range(1, max_row));
  t.rows = 16'($urandom_range(1, 4));
  t.planes = 16'($urandom_range(0, 2) == 0 ? $urandom_range(2, 3) : 1);
  t.ext_row_stride = 32'(t.row_bytes) + (($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 200));
  t.ext_plane_stride = t.ext_row_stride * 32'(t.rows) + $urandom_range(0, 300);
  t.spm_row_stride = SPM_AW'(t.row_bytes) +
      SPM_AW'(($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 100));
  t.spm_plane_stride = SPM_AW'(int'(t.spm_row_stride) * int'(t.rows) + $urandom_range(0, 100));
  spm_ext = int'(t.planes - 1) * int'(t.spm_plane_stride) +
            int'(t.rows - 1) * int'(t.spm_row_stride) + int'(t.row_bytes);
  ext_ext = int'(t.planes - 1) * int'(t.ext_plane_stride) +
            int'(t.rows - 1) * int'(t.ext_row_stride) + int'(t.row_bytes);
  if (spm_ext >= CFG.SPM_BYTES) begin
    t.planes = 1;
    t.rows   = 1;
    spm_ext  = int'(t.row_bytes);
  end
  t.spm_addr = SPM_AW'($urandom_range(0, CFG.SPM_BYTES - spm_ext));
  // external: a random page, often just below a 4 KiB boundary
  t.ext_addr = 40'h12_0000_0000 + AXI_AW'($urandom_range(0, 4095) * 4096);
  if ($urandom_range(0, 1) == 0) t.ext_addr += AXI_AW'(4096 - $urandom_range(1, 3 * NBY));
  else t.ext_addr += AXI_AW'($urandom_range(0, 4095));
  if (ext_ext == 0) t.ext_addr = t.ext_addr;
  return t;
endfunction

// the destination map and the expected result of a task
task automatic build_model(input dma_task_t t);
  logic        [AXI_AW-1:0] e;
  int unsigned              s;
  bit                       beat_seen        [logic [AXI_AW-1:0]];
  bit                       lane_seen        [logic [AXI_AW-1:0]];
  bit                       any_resp_err;
  bit                       any_lane_touched;
  bit                       any_lane_task;
  map_e2s.delete();
  map_s2e.delete();
  dst_seen.delete();
  any_resp_err     = 1'b0;
  any_lane_touched = 1'b0;
  any_lane_task    = 1'b0;
  exp_pois_lanes   = 0;
  for (int p = 0; p < int'(t.planes); p++)
    for (int r = 0; r < int'(t.rows); r++)
      for (int c = 0; c < int'(t.row_bytes); c++) begin
        e = t.ext_addr + AXI_AW'(p) * AXI_AW'(t.ext_plane_stride) +
            AXI_AW'(r) * AXI_AW'(t.ext_row_stride) + AXI_AW'(c);
        s = int'(t.spm_addr) + p * int'(t.spm_plane_stride) + r * int'(t.spm_row_stride) + c;
        if (t.dir == 1'b0) begin
          if (map_s2e.exists(s)) fail("testbench: overlapping scratchpad destination");
          map_s2e[s]             = e;
          beat_seen[(e>>SZ)<<SZ] = 1'b1;
          if (lane_rpoison(e)) any_lane_task = 1'b1;
          // destination lane poisoned when any byte came from a poisoned source lane
          if (ext_src_pois(e) && !lane_seen.exists(AXI_AW'(s >> 3))) begin
            lane_seen[AXI_AW'(s>>3)] = 1'b1;
            exp_pois_lanes++;
          end
        end else begin
          if (map_e2s.exists(e)) fail("testbench: overlapping external destination");
          map_e2s[e] = AXI_AW'(s);
          if (spm_lane_pois(s) && !lane_seen.exists(e >> 3)) begin
            lane_seen[e>>3] = 1'b1;
            exp_pois_lanes++;
          end
        end
      end
  foreach (cls_ok[i]) cls_ok[i] = 1'b0;
  if (t.dir == 1'b0) begin
    foreach (beat_seen[b]) begin
      if (beat_resp(b) != AXI_RESP_OKAY) any_resp_err = 1'b1;
      for (int k = 0; k < NSUB; k++) if (lane_rpoison(b + AXI_AW'(k * 8))) any_lane_touched = 1'b1;
    end
    // first error class: bus error and RPOISON may come in either order
    if (!any_resp_err && !any_lane_touched) cls_ok[ERR_NONE] = 1'b1;
    if (any_resp_err) cls_ok[ERR_RD_BUS] = 1'b1;
    if (any_lane_touched) cls_ok[ERR_RPOISON] = 1'b1;
    if (any_lane_touched && !any_lane_task && !any_resp_err) cls_ok[ERR_NONE] = 1'b1;
  end else begin
    cls_ok[ERR_NONE] = 1'b1;  // adjusted at the end if a B response carried an error
  end
endtask

task automatic check_task_done();
  int unsigned cnt;
  int unsigned cls;
  task_cycles = cyc - task_cycles;
  if (cur_task.dir == 1'b0) begin
    foreach (map_s2e[s])
    if (!dst_seen.exists(AXI_AW'(s))) begin
      fail($sformatf("load done before scratchpad byte %h was written", s));
      break;
    end
    if (rd_out != 0) fail($sformatf("load done with %0d reads outstanding", rd_out));
  end else begin
    foreach (map_e2s[e])
    if (!dst_seen.exists(e)) begin
      fail($sformatf("store done before external byte %h was written", e));
      break;
    end
    if (aw_q.size() != 0 || b_q.size() != 0 || wr_out != 0)
      fail($sformatf("store done with %0d writes awaiting their B response", wr_out));
    if (task_b_err) begin
      foreach (cls_ok[i]) cls_ok[i] = 1'b0;
      cls_ok[ERR_WR_BUS] = 1'b1;
    end
  end
  cls = int'(task_result.err_cls);
  if (!cls_ok[cls]) fail($sformatf("task %0d: result class %0d not expected", task_no, cls));
  cnt = task_result.poison_count;
  if (cnt < exp_pois_lanes || cnt > n_pois_lane_wr - pois_wr_at_start)
    fail($sformatf(
         "task %0d: poison count %0d; %0d poisoned destination lanes, %0d poisoned lane writes",
         task_no,
         cnt,
         exp_pois_lanes,
         n_pois_lane_wr - pois_wr_at_start
         ));
  if (cls != ERR_NONE && n_err_evt == err_evt_at_start)
    fail($sformatf("task %0d: error class %0d without an o_err report", task_no, cls));
endtask

// issue one task and wait for its o_task_done
task automatic run_task(input dma_task_t t);
  int unsigned start;
  cur_task = t;
  build_model(t);
  task_b_err       = 1'b0;
  pois_wr_at_start = n_pois_lane_wr;
  err_evt_at_start = n_err_evt;
  @(negedge clk);
  task_valid = 1'b1;
  task_in    = t;
  #2;
  while (!task_ready) begin
    @(negedge clk);
    #2;
  end
  task_active = 1'b1;
  task_cycles = cyc;
  @(posedge clk);
  @(negedge clk);
  task_valid = 1'b0;
  task_in    = '0;
  start      = cyc;
  while (task_active && cyc - start < 200000) @(posedge clk);
  if (task_active) begin
    fail($sformatf(
         "task %0d (dir %0d, %0d x %0d x %0d bytes) never completed",
         task_no,
         t.dir,
         t.planes,
         t.rows,
         t.row_bytes
         ));
    task_active = 1'b0;
  end
  task_no++;
  // o_task_done must not repeat
  repeat (3) @(posedge clk);
endtask
