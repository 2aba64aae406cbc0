// ri_test_perf: throughput of the array with operands in the scratchpad (Vision-inference
// performance targets). A 1x1 convolution, 256 input channels, 128 output channels, 256
// pixels (16 x 16), first dense INT8, then with 50% random weight zeros. The operands are
// loaded by DMA commands first; the compute command is then submitted alone and timed
// from its doorbell to its completion record's address phase; a DMA store follows and
// the whole output is checked. The requirements' targets (section 8) are asserted: dense
// utilization at least 90% of 512 MACs per cycle, the sparse layer at most 60% of the
// dense cycles.
// +PERF=dma instead measures 16-beat DMA reads through the scratchpad arbiter against a
// fixed 200-cycle memory latency (no backpressure): a load of 128 KiB in rows of 4 KiB
// (16-beat bursts, never a partial one), R-channel busy cycles of the load IDs from the
// first to the last load beat, asserted at least 85%; once alone and once with the
// scrubber reading the scratchpad every cycle (the only traffic that can share the
// arbiter with a DMA command: commands run one at a time and band streaming is not built
// in this release). Both figures are printed.
class ri_test_perf extends ri_test_base;
  localparam real UTIL_TARGET = 90.0;
  localparam real SPARSE_TARGET = 60.0;
  localparam real RBUSY_TARGET = 85.0;
  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 2000000;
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
    return l;
  endfunction

  task timed(ri_gen_wmat::sparsity_e sp, output longint cycles);
    ri_layer l = shape();
    bit [DESC_BITS-1:0] cmp;
    longint ca;
    longint t_rec = -1;
    spm_next = 0;
    l = queue_layer(l, sp, 0);
    // hold the compute command back: submit the loads alone first
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    submit(0);
    wait_done();
    add(cmp);
    ca = cpl_base + 32 * (prod & ((1 << ring_log2) - 1));
    submit(0);
    wait_done();
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].bytes.exists(ca)) t_rec = env.mon.wr_log[i].t_aw;
    cycles = (t_rec < 0) ? 0 : t_rec - t_doorbell;
    if (t_rec < 0) ri_log::error("perf: completion record of the compute command not seen");
    sample_layer(l, sp);
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    wait_done();
  endtask

  // One 128 KiB load; returns the R busy percentage of the load IDs.
  task dma_read(bit scrub, output real busy);
    ri_dma_op op = new();
    byte unsigned src[];
    int n = 131072;
    longint b0 = env.mon.r_beats_id[AXI_ID_LOAD0] + env.mon.r_beats_id[AXI_ID_LOAD1];
    longint t_first;
    longint t_last;
    longint beats;
    src = new[n];
    foreach (src[i]) src[i] = 8'($urandom);
    op.ext_addr = (ext_alloc(n + 4096) + 4095) / 4096 * 4096;
    env.put_ext(op.ext_addr, src);
    op.dir = 0;
    op.spm_addr = scrub ? 262144 : 0;
    op.row_bytes = 4096;
    op.rows = n / 4096;
    op.ext_row_stride = 4096;
    op.spm_row_stride = 4096;
    add_dma(op);
    if (scrub) begin
      env.apb.wr(REG_SCRUB_INTV, 1);
      env.apb.wr(REG_SCRUB_CTRL, 1);
    end
    foreach (env.mon.r_last_id[i]) begin
      env.mon.r_first_id[i] = -1;
    end
    submit();
    wait_done();
    if (scrub) env.apb.wr(REG_SCRUB_CTRL, 0);
    t_first = env.mon.r_first_id[AXI_ID_LOAD0];
    if (env.mon.r_first_id[AXI_ID_LOAD1] >= 0 &&
        (t_first < 0 || env.mon.r_first_id[AXI_ID_LOAD1] < t_first))
      t_first = env.mon.r_first_id[AXI_ID_LOAD1];
    t_last = env.mon.r_last_id[AXI_ID_LOAD0];
    if (env.mon.r_last_id[AXI_ID_LOAD1] > t_last) t_last = env.mon.r_last_id[AXI_ID_LOAD1];
    beats = env.mon.r_beats_id[AXI_ID_LOAD0] + env.mon.r_beats_id[AXI_ID_LOAD1] - b0;
    if (beats != n / WBY) ri_log::error($sformatf("perf: %0d load beats for %0d", beats, n / WBY));
    busy = (t_first < 0 || t_last <= t_first) ? 0.0 :
        100.0 * real'(beats) / real'(t_last - t_first + 1);
    if (scrub)
      $display("PERF dma_read_busy_with_scrubber=%0.1f%% target=%0.0f%% (%0d beats, %0d..%0d)",
               busy, RBUSY_TARGET, beats, t_first, t_last);
    else
      $display("PERF dma_read_busy=%0.1f%% target=%0.0f%% (%0d beats, cycles %0d..%0d)", busy,
               RBUSY_TARGET, beats, t_first, t_last);
    if (busy < RBUSY_TARGET)
      ri_log::error($sformatf("perf: R channel busy %0.1f%%%s, below the %0.0f%% target", busy,
                              scrub ? " with scrubber traffic" : "", RBUSY_TARGET));
  endtask

  virtual task body();
    longint cd;
    longint cs;
    real ideal = 128.0 * 256.0 * 256.0 / 512.0;
    real util;
    real ratio;
    string what = "conv";
    void'($value$plusargs("PERF=%s", what));
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) ri_log::error("perf test runs on Vision-inference only");
    if (what == "dma") begin
      real b0;
      real b1;
      env.acfg.rd_lat_min = 200;
      env.acfg.rd_lat_max = 200;
      // every scratchpad word the scrubber reads must be defined: it starts at word 0
      // and reads about one word per cycle during the second load
      begin
        byte unsigned init[];
        init = new[262144];
        foreach (init[i]) init[i] = 8'($urandom);
        load_blob(spm_alloc(262144), init);
        submit();
        wait_done();
      end
      dma_read(0, b0);
      dma_read(1, b1);
      return;
    end
    timed(ri_gen_wmat::SP_DENSE, cd);
    util = (cd == 0) ? 0.0 : 100.0 * ideal / real'(cd);
    $display("PERF conv1x1_dense cycles=%0d util=%0.1f%% target=90%% (make test, perf_conv1x1_v)",
             cd, util);
    if (util < UTIL_TARGET)
      ri_log::error($sformatf("perf: dense INT8 1x1 utilization %0.1f%%, below the %0.0f%% target",
                              util, UTIL_TARGET));
    timed(ri_gen_wmat::SP_RAND50, cs);
    ratio = (cd == 0) ? 100.0 : 100.0 * real'(cs) / real'(cd);
    $display("PERF conv1x1_sparse50 cycles=%0d ratio=%0.1f%% target=60%% (make test, %s)",
             cs, ratio, "perf_conv1x1_v");
    if (cs == 0 || ratio > SPARSE_TARGET)
      ri_log::error($sformatf("perf: 50%% sparse layer at %0.1f%% of the dense cycles, %s %0.0f%%",
                              ratio, "above", SPARSE_TARGET));
  endtask
endclass
