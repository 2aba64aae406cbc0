// ri_test_ext_dma: 16-beat DMA reads against a fixed 200-cycle memory latency while the
// compute pipeline shares the scratchpad (requirements, section 8: 85% of read data cycles
// busy), Vision-inference only. The layer of ri_test_ext_perf (dense INT8 1x1, 256 -> 128
// channels, 16 x 16 pixels, input and output external) runs in two bands of eight rows:
// band 0's load runs alone, band 1's load (eight rows of 4 KiB, 64 bursts of 16 beats)
// runs into the other input buffer while band 0 computes, so its scratchpad writes compete
// with the window fills, weight reads and post-processor traffic in the bank arbiters.
// The test logs every R beat of the load IDs, takes band 1's beats (the second half), and
// asserts that they kept at least 85% of the R cycles between their first and last beat
// busy, and that the MAC array issued in that window (the compute traffic was there); it
// fails otherwise. Output, buffers and record are checked against the model as in
// ri_test_ext_perf.
class ri_test_ext_dma extends ri_test_ext_perf;
  localparam int DMA_BAND_ROWS = 8;
  localparam real RBUSY_TARGET = 85.0;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function ri_layer shape();
    ri_layer l = super.shape();
    l.band_rows = DMA_BAND_ROWS;
    l.in_buf_size = l.in_span() * l.in_row_pitch / 256;
    l.out_buf_size = DMA_BAND_ROWS * l.out_row_pitch / 256;
    return l;
  endfunction

  virtual task body();
    ri_layer l = shape();
    bit [DESC_BITS-1:0] cmp;
    bit [DESC_BITS-1:0] tail[$];
    longint ts[$];
    longint t_first;
    longint t_last;
    int band_beats;
    int n_mac = 0;
    real busy;
    if (CFG.NUM_LANES != 16) ri_log::error("ext_dma runs on Vision-inference only");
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
    add(cmp);
    env.mon.r_beat_t.delete();
    env.mon.r_beat_id.delete();
    env.mon.log_r_beats = 1;
    env.prb.mac_t.delete();
    env.prb.log_dense = 1;
    submit(0);
    wait_done();
    env.prb.log_dense = 0;
    env.mon.log_r_beats = 0;
    foreach (env.mon.r_beat_t[i])
      if (env.mon.r_beat_id[i] == AXI_ID_LOAD0 || env.mon.r_beat_id[i] == AXI_ID_LOAD1)
        ts.push_back(env.mon.r_beat_t[i]);
    band_beats = DMA_BAND_ROWS * l.in_row_pitch / WBY;
    if (ts.size() != 2 * band_beats) begin
      ri_log::error($sformatf("ext_dma: %0d load beats, expected %0d", ts.size(),
                              2 * band_beats));
    end else begin
      t_first = ts[band_beats];
      t_last = ts[2*band_beats-1];
      busy = 100.0 * real'(band_beats) / real'(t_last - t_first + 1);
      foreach (env.prb.mac_t[i])
        if (env.prb.mac_t[i] >= t_first && env.prb.mac_t[i] <= t_last) n_mac++;
      $display("%s", $sformatf({"PERF dma_read_busy_with_compute=%0.1f%% target=%0.0f%% ",
                                "(%0d beats of band 1's load, cycles %0d..%0d, MAC array ",
                                "issuing in %0d of them; make test, ext_dma_v)"}, busy,
                               RBUSY_TARGET, band_beats, t_first, t_last, n_mac));
      if (n_mac == 0)
        ri_log::error("ext_dma: the MAC array did not issue during band 1's load");
      if (busy < RBUSY_TARGET)
        ri_log::error($sformatf("ext_dma: R busy %0.1f%% with compute traffic, below %0.0f%%",
                                busy, RBUSY_TARGET));
    end
    foreach (tail[i]) add(tail[i]);
    submit();
    wait_done();
  endtask
endclass
