// ri_test_perf_fp8: FP8 throughput of the array with operands in the scratchpad
// (Vision-inference target: a dense E4M3 128x256x128 matrix multiply sustains at least 85%
// of 256 FP8 MACs per cycle; the requirements' next release and "Rialto-NPU architecture",
// section 12.2: two FP8 MACs per four cells). The layer: 128 pixels of 256 E4M3 input
// channels, 128 output channels, dense E4M3 weights, E4M3 output. The operands are loaded
// first, the compute command is then submitted alone and timed from its doorbell to its
// completion record's address phase (as ri_test_perf_bf16); a DMA store follows and the
// whole output is checked against the model. Fails below the target.
class ri_test_perf_fp8 extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 2000000;
  endfunction

  virtual task body();
    ri_layer l = new();
    bit [DESC_BITS-1:0] cmp;
    longint ca;
    longint t_rec = -1;
    longint cycles;
    real ideal = 128.0 * 256.0 * 128.0 / 256.0;
    real util;
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) ri_log::error("FP8 perf test runs on Vision-inference only");
    l.mode = MODE_MATMUL;
    l.fp8 = 1;
    l.out_fp8 = 1;
    l.in_h = 8;
    l.in_w = 16;
    l.in_c = 256;
    l.out_h = 8;
    l.out_w = 16;
    l.out_c = 128;
    l.in_pix_pitch = 256;
    l.in_row_pitch = 256 * 16;
    l.out_pix_pitch = 128;
    l.out_row_pitch = 128 * 16;
    spm_next = 0;
    l = queue_feat(l, ri_gen_wmat::SP_DENSE, 0, ri_gen_params::PWL_SIGMOID, 0);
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
    sample_feat(l, int'(ri_gen_wmat::SP_DENSE));
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    wait_done();
    util = (cycles == 0) ? 0.0 : 100.0 * ideal / real'(cycles);
    $display("PERF fp8_matmul128x256x128 cycles=%0d util=%0.1f%% target=85%% (make test, %s)",
             cycles, util, "perf_fp8_v");
    if (util < 85.0)
      ri_log::error($sformatf("FP8 utilization %0.1f%% of 256 MACs below the 85%% target", util));
  endtask
endclass
