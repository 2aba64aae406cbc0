// ri_test_perf_bf16: BF16 throughput of the array with operands in the scratchpad
// (Vision-inference target: at least 85 % of 128 BF16 MACs per cycle on a dense matrix
// multiply). A 128 x 128 x 128 dense BF16 matrix multiply (128 pixels of 128 input
// channels, 128 output channels, BF16 output): the operands are loaded first, the compute
// command is then submitted alone and timed from its doorbell to its completion record's
// address phase (as ri_test_perf); a DMA store follows and the whole output is checked
// against the model. Fails below the target. +RES=1 (perf_bf16_res_v) adds a BF16
// residual tensor (residual_en, BF16 output), measured and asserted the same way.
class ri_test_perf_bf16 extends ri_test_base;
  int res;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 2000000;
    void'($value$plusargs("RES=%d", res));
  endfunction

  virtual task body();
    ri_layer l = new();
    bit [DESC_BITS-1:0] cmp;
    longint ca;
    longint t_rec = -1;
    longint cycles;
    real ideal = 128.0 * 128.0 * 128.0 / 128.0;
    real util;
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) ri_log::error("BF16 perf test runs on Vision-inference only");
    l.mode = MODE_MATMUL;
    l.dtype = DT_BF16;
    l.out_fmt = 1;
    l.residual_en = (res != 0);
    l.in_h = 8;
    l.in_w = 16;
    l.in_c = 128;
    l.out_h = 8;
    l.out_w = 16;
    l.out_c = 128;
    l.in_pix_pitch = 256;
    l.in_row_pitch = 256 * 16;
    l.out_pix_pitch = 256;
    l.out_row_pitch = 256 * 16;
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
    $display("PERF bf16_matmul128%s cycles=%0d util=%0.1f%% target=85%% (make test, %s)",
             res ? "_residual" : "", cycles, util, res ? "perf_bf16_res_v" : "perf_bf16_v");
    if (util < 85.0)
      ri_log::error($sformatf("BF16 utilization %0.1f%% below the 85%% target", util));
  endtask
endclass
