// ri_test_perf: throughput of the array with operands in the scratchpad (Vision-inference
// performance targets). A 1x1 convolution, 256 input channels, 128 output channels, 256
// pixels (16 x 16), first dense INT8, then with 50% random weight zeros. The operands are
// loaded by DMA commands first; the compute command is then submitted alone and timed
// from its doorbell to its completion record's address phase; a DMA store follows and
// the whole output is checked. Prints the figures; misses do not fail the test.
class ri_test_perf extends ri_test_base;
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

  virtual task body();
    longint cd;
    longint cs;
    real ideal = 128.0 * 256.0 * 256.0 / 512.0;
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) ri_log::error("perf test runs on Vision-inference only");
    timed(ri_gen_wmat::SP_DENSE, cd);
    $display("PERF conv1x1_dense cycles=%0d util=%0.1f%% target=90%% (make test, perf_conv1x1_v)",
             cd, cd == 0 ? 0.0 : 100.0 * ideal / real'(cd));
    timed(ri_gen_wmat::SP_RAND50, cs);
    $display("PERF conv1x1_sparse50 cycles=%0d ratio=%0.1f%% target=60%% (make test, %s)",
             cs, cd == 0 ? 0.0 : 100.0 * real'(cs) / real'(cd), "perf_conv1x1_v");
  endtask
endclass
