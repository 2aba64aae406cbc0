// ri_test_ext_perf: the requirements' performance layer (section 8: dense INT8 1x1
// convolution, 256 input channels, 128 output channels, 256 pixels as 16 x 16) with its
// input and output in external memory (band streaming), Vision-inference only. band_rows
// is 2: eight bands of 32 pixels (two pixel groups each), input buffers of 8 KiB (two
// rows of 4 KiB) and output buffers of 4 KiB, both exact. The memory answers reads and
// writes after a fixed 200 cycles, without backpressure. The weights and parameters are
// loaded first; the compute command is then submitted alone and timed from its doorbell
// to its completion record's address phase, as perf_conv1x1_v times the resident layer.
// The requirements give no target for this layer in external memory: the test prints the
// MAC utilization and the PERF_BAR_* advances, and asserts what it can: the output and
// buffers match the model (scoreboard), and the overlap of band streaming happened, that
// is some band load (an AR or the last R beat of a burst on a load ID) and some band
// store (an AW, the last W beat or the B on the store ID) fell in a cycle in which the
// MAC array issued (probe monitor); it fails otherwise.
class ri_test_ext_perf extends ri_test_ext;
  localparam int BAND_ROWS = 2;

  function new(ri_env e, string n);
    super.new(e, n);
    self_check = 0;
    max_cycles = 3000000;
    env.acfg.ideal();
    env.acfg.rd_lat_min = 200;
    env.acfg.rd_lat_max = 200;
    env.acfg.wr_lat_min = 200;
    env.acfg.wr_lat_max = 200;
  endfunction

  function ri_layer shape();
    ri_layer l = new();
    l.mode = MODE_CONV;
    l.in_h = 16;
    l.in_w = 16;
    l.in_c = 256;
    l.out_h = 16;
    l.out_w = 16;
    l.out_c = 128;
    l.in_pix_pitch = 256;
    l.in_row_pitch = 256 * 16;
    l.out_pix_pitch = 128;
    l.out_row_pitch = 128 * 16;
    l.act = ACT_NONE;
    l.ext_io = 1;
    l.band_rows = BAND_ROWS;
    l.in_buf_size = l.in_span() * l.in_row_pitch / 256;
    l.out_buf_size = BAND_ROWS * l.out_row_pitch / 256;
    return l;
  endfunction

  virtual task body();
    ri_layer l = shape();
    bit [DESC_BITS-1:0] cmp;
    bit [DESC_BITS-1:0] tail[$];
    longint ca;
    longint t_rec = -1;
    longint cycles;
    longint b0[4];
    longint b1[4];
    bit mac[longint];
    int n_ld = 0;
    int n_st = 0;
    real ideal = 128.0 * 256.0 * 256.0 / 512.0;
    real util;
    if (CFG.NUM_LANES != 16) ri_log::error("perf_ext runs on Vision-inference only");
    g.ext_in_off = 0;
    g.ext_out_off = 0;
    g.out_first = 0;
    l = queue_ext(l, ri_gen_wmat::SP_DENSE);
    // hold the command and the buffer stores back: submit the loads alone first
    tail.push_front(pending.pop_back());
    void'(pending_irq.pop_back());
    tail.push_front(pending.pop_back());
    void'(pending_irq.pop_back());
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    submit(0);
    wait_done();
    read_bars(b0);
    add(cmp);
    ca = cpl_base + 32 * (prod & ((1 << ring_log2) - 1));
    env.prb.mac_t.delete();
    env.prb.log_dense = 1;
    submit(0);
    wait_done();
    env.prb.log_dense = 0;
    read_bars(b1);
    bar_advance(b0, b1);
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].bytes.exists(ca)) t_rec = env.mon.wr_log[i].t_aw;
    if (t_rec < 0) ri_log::error("perf_ext: completion record of the compute command not seen");
    cycles = (t_rec < 0) ? 0 : t_rec - t_doorbell;
    util = (cycles == 0) ? 0.0 : 100.0 * ideal / real'(cycles);
    // overlap: band traffic in cycles in which the MAC array issued
    foreach (env.prb.mac_t[i]) mac[env.prb.mac_t[i]] = 1;
    foreach (env.mon.ar_log_t[i])
      if ((env.mon.ar_log_id[i] == AXI_ID_LOAD0 || env.mon.ar_log_id[i] == AXI_ID_LOAD1) &&
          mac.exists(env.mon.ar_log_t[i])) n_ld++;
    foreach (env.mon.rl_log_t[i])
      if ((env.mon.rl_log_id[i] == AXI_ID_LOAD0 || env.mon.rl_log_id[i] == AXI_ID_LOAD1) &&
          mac.exists(env.mon.rl_log_t[i])) n_ld++;
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].id == AXI_ID_STORE && env.mon.wr_log[i].t_aw > t_doorbell &&
          (mac.exists(env.mon.wr_log[i].t_aw) || mac.exists(env.mon.wr_log[i].t_wlast) ||
           mac.exists(env.mon.wr_log[i].t_b))) n_st++;
    env.cov.sample_band(l, bar_delta);
    $display("%s", $sformatf({"PERF conv1x1_ext cycles=%0d util=%0.1f%% (dense INT8 1x1, ",
                              "256->128 ch, 256 px, input and output external, 200-cycle ",
                              "memory, band_rows=%0d, %0d bands) PERF_BAR load=%0d in=%0d ",
                              "out=%0d store=%0d, band loads/stores during MAC issue %0d/%0d ",
                              "(no target; make test, perf_ext_v)"}, cycles, util, BAND_ROWS,
                             l.n_bands(), bar_delta[0], bar_delta[1], bar_delta[2],
                             bar_delta[3], n_ld, n_st));
    if (env.prb.mac_t.size() == 0) ri_log::error("perf_ext: the MAC array never issued");
    if (n_ld == 0)
      ri_log::error("perf_ext: no band load traffic while the MAC array issued (no overlap)");
    if (n_st == 0)
      ri_log::error("perf_ext: no band store traffic while the MAC array issued (no overlap)");
    // the buffer stores, then the final checks
    foreach (tail[i]) add(tail[i]);
    submit();
    wait_done();
  endtask
endclass
