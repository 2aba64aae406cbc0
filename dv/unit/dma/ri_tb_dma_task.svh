// ri_tb_dma_task: task generation, issue and end-of-task checks of ri_tb_dma, per task
// port (0 load, 1 store). Each port holds one task at a time; the two ports run
// independently, so a load and a store may be in flight together.

bit dst_seen_ld[int unsigned];  // scratchpad bytes written by the current load
bit dst_seen_st[logic [AXI_AW-1:0]];  // external bytes written by the current store
bit allow_err;
int unsigned p_berr;  // per mille of write bursts answered SLVERR
bit task_b_err;  // a B response of the current store carried an error
int unsigned pois_wr_at_start[2];
int unsigned err_evt_at_start[2];
int unsigned exp_pois_lanes[2];
bit cls_ok[2][16];  // acceptable result classes of the port's task
int unsigned task_cycles[2];
int unsigned n_ar_abort;  // AR / AW handshakes while i_abort is high
int unsigned n_aw_abort;
int unsigned n_rd_err_in_store;  // read error reports while a store task was active
int unsigned n_wr_err_in_load;  // write error reports while a load task was active
int unsigned last_r_cyc;  // last R handshake
int unsigned last_b_cyc;  // last B handshake
// watchdog test: per mille of read bursts (by AR address) and write bursts (by AW
// address) answered long_lat cycles late; task_long: the port's task had such a burst
int unsigned p_long_rd;
int unsigned p_long_wr;
int unsigned long_lat;
bit task_long[2];
int unsigned n_to_evt[2];  // TIMEOUT reports of the load and store IDs
int unsigned n_to_in_other[2];  // ... while the other port's task was active
int unsigned done_cyc[2];  // cycle of the last done pulse per port
int unsigned offer_cyc[2];  // first cycle of the port's last task offer
// Address split for tasks that run together: loads use the lower half of the
// scratchpad and external region A, stores the upper half and external region B, so a
// load never reads what a running store writes and the reverse.
bit conc_split;
int unsigned p_spm_src_pois;  // per mille of poisoned source lanes of stores in conc_round
int unsigned n_ld_pois_in_store;  // poisoned scratchpad lane writes while a store ran
int unsigned n_st_pois_in_load;  // poisoned W lanes while a load ran

function automatic string port_name(input int p);
  if (p == 0) return "load";
  return "store";
endfunction

task automatic tb_reset_state();
  cyc               = 0;
  errors            = 0;
  first_error       = "";
  csr               = '0;
  csr.drain_limit   = 32'd100000;
  ld_valid          = 1'b0;
  ld_task_in        = '0;
  st_valid          = 1'b0;
  st_task_in        = '0;
  abort             = 1'b0;
  fetch_ar_valid    = 1'b0;
  fetch_ar_addr     = '0;
  fetch_ar_len      = '0;
  cpl_aw_valid      = 1'b0;
  cpl_aw_addr       = '0;
  cpl_aw_len        = '0;
  cpl_w_valid       = 1'b0;
  cpl_w_data        = '0;
  cpl_w_strb        = '0;
  cpl_w_last        = 1'b0;
  cli_on            = 1'b0;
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
  n_ar              = 0;
  n_aw              = 0;
  n_rbeats          = 0;
  n_wbeats          = 0;
  n_b               = 0;
  n_done            = 0;
  n_err_evt         = '{0, 0};
  n_spm_wr          = 0;
  n_pois_lane_wr    = '{0, 0};
  n_both_cyc        = 0;
  n_rw_cyc          = 0;
  n_same_done       = 0;
  n_ar_abort        = 0;
  n_aw_abort        = 0;
  n_rd_err_in_store = 0;
  n_wr_err_in_load  = 0;
  last_r_cyc        = 0;
  last_b_cyc        = 0;
  interleaves       = 0;
  reorders          = 0;
  last_rid          = '0;
  r_hold            = 1'b0;
  r_idx             = 0;
  b_hold            = 1'b0;
  b_idx             = 0;
  lat_min           = 2;
  lat_max           = 60;
  p_arready         = 70;
  p_awready         = 70;
  p_wready          = 80;
  p_rgap            = 15;
  p_spm_rd          = 80;
  p_spm_wr          = 80;
  p_rpoison         = 0;
  p_rerr            = 0;
  p_berr            = 0;
  salt              = 1;
  b_lat_max         = 40;
  task_active       = '{1'b0, 1'b0};
  task_aborted      = '{1'b0, 1'b0};
  task_no           = 0;
  allow_err         = 1'b0;
  task_b_err        = 1'b0;
  conc_split        = 1'b0;
  p_spm_src_pois    = 0;
  p_long_rd         = 0;
  p_long_wr         = 0;
  long_lat          = 0;
  task_long         = '{1'b0, 1'b0};
  n_to_evt          = '{0, 0};
  n_to_in_other     = '{0, 0};
  n_ld_pois_in_store = 0;
  n_st_pois_in_load = 0;
  perf_on           = 1'b0;
  perf_busy         = 0;
  perf_first        = 0;
  perf_first_r      = 0;
  perf_last         = 0;
  ar_wait           = 1'b0;
  aw_wait           = 1'b0;
  w_wait            = 1'b0;
  sw_wait           = 1'b0;
  sr_wait           = 1'b0;
endtask

// random 3-D task; sizes bounded by max_row
function automatic dma_task_t gen_task(input bit dir, input int unsigned max_row);
  dma_task_t   t;
  int unsigned ext_ext;
  int unsigned spm_ext;
  int unsigned spm_lo;
  int unsigned spm_span;
  int unsigned k;
  t = '0;
  t.dir = dir;
  spm_lo = 0;
  spm_span = CFG.SPM_BYTES;
  if (conc_split) begin
    spm_span = CFG.SPM_BYTES / 2;
    spm_lo   = dir ? spm_span : 0;
  end
  k = $urandom_range(0, 3);
  t.row_bytes = 16'((k == 0) ? $urandom_range(1, 16) : (k == 1) ? $urandom_range(1, 3 * NBY) :
                    $urandom_range(1, max_row));
  if (int'(t.row_bytes) > spm_span / 2) t.row_bytes = 16'(spm_span / 2);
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
  if (spm_ext >= spm_span) begin
    t.planes = 1;
    t.rows   = 1;
    spm_ext  = int'(t.row_bytes);
  end
  t.spm_addr = SPM_AW'(spm_lo + $urandom_range(0, spm_span - spm_ext));
  // external: a random page, often just below a 4 KiB boundary; region B for stores
  // that run together with loads
  t.ext_addr = ((conc_split && dir) ? 40'h13_0000_0000 : 40'h12_0000_0000) +
      AXI_AW'($urandom_range(0, 4095) * 4096);
  if ($urandom_range(0, 1) == 0) t.ext_addr += AXI_AW'(4096 - $urandom_range(1, 3 * NBY));
  else t.ext_addr += AXI_AW'($urandom_range(0, 4095));
  if (ext_ext == 0) t.ext_addr = t.ext_addr;
  return t;
endfunction

// the destination map and the expected result of a task (its port's model only)
task automatic build_model(input dma_task_t t);
  logic        [AXI_AW-1:0] e;
  int unsigned              s;
  int                       p;
  bit                       beat_seen        [logic [AXI_AW-1:0]];
  bit                       lane_seen        [logic [AXI_AW-1:0]];
  bit                       any_resp_err;
  bit                       any_lane_touched;
  bit                       any_lane_task;
  p = int'(t.dir);
  if (p == 0) begin
    map_s2e.delete();
    dst_seen_ld.delete();
  end else begin
    map_e2s.delete();
    dst_seen_st.delete();
  end
  any_resp_err      = 1'b0;
  any_lane_touched  = 1'b0;
  any_lane_task     = 1'b0;
  exp_pois_lanes[p] = 0;
  for (int pl = 0; pl < int'(t.planes); pl++)
    for (int r = 0; r < int'(t.rows); r++)
      for (int c = 0; c < int'(t.row_bytes); c++) begin
        e = t.ext_addr + AXI_AW'(pl) * AXI_AW'(t.ext_plane_stride) +
            AXI_AW'(r) * AXI_AW'(t.ext_row_stride) + AXI_AW'(c);
        s = int'(t.spm_addr) + pl * int'(t.spm_plane_stride) + r * int'(t.spm_row_stride) + c;
        if (p == 0) begin
          if (map_s2e.exists(s)) fail("testbench: overlapping scratchpad destination");
          map_s2e[s]             = e;
          beat_seen[(e>>SZ)<<SZ] = 1'b1;
          if (lane_rpoison(e)) any_lane_task = 1'b1;
          // destination lane poisoned when any byte came from a poisoned source lane
          if (ext_src_pois(e) && !lane_seen.exists(AXI_AW'(s >> 3))) begin
            lane_seen[AXI_AW'(s>>3)] = 1'b1;
            exp_pois_lanes[0]++;
          end
        end else begin
          if (map_e2s.exists(e)) fail("testbench: overlapping external destination");
          map_e2s[e] = AXI_AW'(s);
          if (spm_lane_pois(s) && !lane_seen.exists(e >> 3)) begin
            lane_seen[e>>3] = 1'b1;
            exp_pois_lanes[1]++;
          end
        end
      end
  foreach (cls_ok[p][i]) cls_ok[p][i] = 1'b0;
  if (p == 0) begin
    foreach (beat_seen[b]) begin
      if (beat_resp(b) != AXI_RESP_OKAY) any_resp_err = 1'b1;
      for (int k = 0; k < NSUB; k++) if (lane_rpoison(b + AXI_AW'(k * 8))) any_lane_touched = 1'b1;
    end
    // first error class: bus error and RPOISON may come in either order
    if (!any_resp_err && !any_lane_touched) cls_ok[0][ERR_NONE] = 1'b1;
    if (any_resp_err) cls_ok[0][ERR_RD_BUS] = 1'b1;
    if (any_lane_touched) cls_ok[0][ERR_RPOISON] = 1'b1;
    if (any_lane_touched && !any_lane_task && !any_resp_err) cls_ok[0][ERR_NONE] = 1'b1;
  end else begin
    cls_ok[1][ERR_NONE] = 1'b1;  // adjusted at the end if a B response carried an error
  end
endtask

task automatic check_task_done(input int p);
  int unsigned cnt;
  int unsigned cls;
  dma_done_t   res;
  res            = p ? st_result : ld_result;
  task_cycles[p] = cyc - task_cycles[p];
  if (p == 0) begin
    if (!task_aborted[0]) begin
      foreach (map_s2e[s])
      if (!dst_seen_ld.exists(s)) begin
        fail($sformatf("load done before scratchpad byte %h was written", s));
        break;
      end
    end
    if (rd_out != 0) fail($sformatf("load done with %0d reads outstanding", rd_out));
  end else begin
    if (!task_aborted[1]) begin
      foreach (map_e2s[e])
      if (!dst_seen_st.exists(e)) begin
        fail($sformatf("store done before external byte %h was written", e));
        break;
      end
    end
    if (aw_q.size() != 0 || b_q.size() != 0 || wr_out != 0)
      fail($sformatf("store done with %0d writes awaiting their B response", wr_out));
    if (task_b_err) begin
      foreach (cls_ok[1][i]) cls_ok[1][i] = 1'b0;
      cls_ok[1][ERR_WR_BUS] = 1'b1;
    end
  end
  // a burst held past the watchdog limit makes TIMEOUT the task's only possible class
  // (the tests that use it inject no other error)
  if (task_long[p]) begin
    foreach (cls_ok[p][i]) cls_ok[p][i] = 1'b0;
    cls_ok[p][ERR_TIMEOUT] = 1'b1;
  end
  cls = int'(res.err_cls);
  if (!cls_ok[p][cls])
    fail($sformatf("%s task %0d: result class %0d not expected", port_name(p), task_id[p],
                   cls));
  cnt = res.poison_count;
  if (cnt < (task_aborted[p] ? 0 : exp_pois_lanes[p]) ||
      cnt > n_pois_lane_wr[p] - pois_wr_at_start[p])
    fail($sformatf(
         "%s task %0d: poison count %0d; %0d poisoned destination lanes, %0d poisoned lane writes",
         port_name(p),
         task_id[p],
         cnt,
         exp_pois_lanes[p],
         n_pois_lane_wr[p] - pois_wr_at_start[p]
         ));
  if (cls != ERR_NONE && n_err_evt[p] == err_evt_at_start[p])
    fail($sformatf("%s task %0d: error class %0d without an o_err report of its path",
                   port_name(p), task_id[p], cls));
endtask

// offer a task on the port of its direction; returns after the handshake
task automatic start_task(input dma_task_t t);
  int p;
  p           = int'(t.dir);
  cur_task[p] = t;
  build_model(t);
  if (p == 1) task_b_err = 1'b0;
  task_aborted[p]     = 1'b0;
  task_long[p]        = 1'b0;
  pois_wr_at_start[p] = n_pois_lane_wr[p];
  err_evt_at_start[p] = n_err_evt[p];
  task_id[p]          = task_no++;
  @(negedge clk);
  if (p == 0) begin
    ld_valid   = 1'b1;
    ld_task_in = t;
  end else begin
    st_valid   = 1'b1;
    st_task_in = t;
  end
  offer_cyc[p] = cyc;
  #2;
  while (!(p ? st_ready : ld_ready)) begin
    @(negedge clk);
    #2;
  end
  task_active[p] = 1'b1;
  task_cycles[p] = cyc;
  @(posedge clk);
  @(negedge clk);
  if (p == 0) begin
    ld_valid   = 1'b0;
    ld_task_in = '0;
  end else begin
    st_valid   = 1'b0;
    st_task_in = '0;
  end
endtask

// wait for the done pulse of port p
task automatic wait_done(input int p);
  int unsigned start;
  start = cyc;
  while (task_active[p] && cyc - start < 200000) @(posedge clk);
  if (task_active[p]) begin
    fail($sformatf(
         "%s task %0d (%0d x %0d x %0d bytes) never completed",
         port_name(p),
         task_id[p],
         cur_task[p].planes,
         cur_task[p].rows,
         cur_task[p].row_bytes
         ));
    task_active[p] = 1'b0;
  end
endtask

// issue one task and wait for its done pulse
task automatic run_task(input dma_task_t t);
  start_task(t);
  wait_done(int'(t.dir));
  // the done pulse must not repeat
  repeat (3) @(posedge clk);
endtask
