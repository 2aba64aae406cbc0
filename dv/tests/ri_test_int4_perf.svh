// ri_test_int4_perf: INT4 throughput with operands in the scratchpad (Vision-inference;
// architecture, section 12.1, Rates: W4A8 at the INT8 rate, W4A16 at the BF16 rate). The
// operands are loaded by DMA commands first; the compute command is then submitted alone
// and timed from its doorbell to its completion record's address phase (as ri_test_perf);
// a DMA store follows and the whole output is checked against the model.
//   +PART=a8   the requirements' dense 1x1 performance layer (16 x 16 pixels, 256 input
//              and 128 output channels) with INT4 weights, G = 64, INT8 activations:
//              fails below 90 % of 512 MACs per cycle. The INT8 version of the layer runs
//              in the same test and its figures are printed.
//   +PART=a16  a dense 128 x 128 x 128 matrix multiply (128 pixels) with INT4 weights,
//              G = 128, BF16 activations and output: fails below 85 % of 128 MACs per
//              cycle. The BF16 version runs in the same test and is printed.
// Beside each figure the test prints the weight bytes the decoder read during the compute
// command: scratchpad read grants of its ports SPM_P_WMETA, SPM_P_WVAL0 and SPM_P_WVAL1
// (hierarchical references, ri_int4_probe) times the word bytes. A probe that saw no
// grant fails the test.
class ri_test_int4_perf extends ri_test_base;
  string        part = "a8";
  ri_int4_probe prb4;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 4000000;
    void'($value$plusargs("PART=%s", part));
    prb4 = new(e);
  endfunction

  function ri_layer shape_a8(bit int4);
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
    l.wt_int4 = int4;
    l.wt_gsel = int4 ? 1 : 0;  // G = 64
    return l;
  endfunction

  function ri_layer shape_a16(bit int4);
    ri_layer l = new();
    l.mode = MODE_MATMUL;
    l.dtype = DT_BF16;
    l.out_fmt = 1;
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
    l.wt_int4 = int4;
    l.wt_gsel = int4 ? 2 : 0;  // G = 128
    return l;
  endfunction

  // Loads the operands of l, then runs its compute command alone; returns the cycles from
  // the doorbell to the record's address phase and the weight bytes read meanwhile.
  task timed(ri_layer l, bit feat, output longint cycles, output longint wbytes);
    bit [DESC_BITS-1:0] cmp;
    longint ca;
    longint t_rec = -1;
    spm_next = 0;
    if (feat) l = queue_feat(l, ri_gen_wmat::SP_DENSE, 0, ri_gen_params::PWL_SIGMOID, 0);
    else l = queue_layer(l, ri_gen_wmat::SP_DENSE, 0);
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    submit(0);
    wait_done();
    add(cmp);
    ca = cpl_base + 32 * (prod & ((1 << ring_log2) - 1));
    prb4.clear();
    prb4.on = 1;
    submit(0);
    wait_done();
    prb4.on = 0;
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].bytes.exists(ca)) t_rec = env.mon.wr_log[i].t_aw;
    cycles = (t_rec < 0) ? 0 : t_rec - t_doorbell;
    wbytes = prb4.wt_bytes();
    if (t_rec < 0) ri_log::error("int4 perf: completion record of the compute command not seen");
    if (wbytes == 0) ri_log::error("int4 perf: the probe saw no weight read grant");
    if (feat) sample_feat(l, int'(ri_gen_wmat::SP_DENSE));
    else sample_layer(l, ri_gen_wmat::SP_DENSE);
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    wait_done();
  endtask

  virtual task body();
    longint c4;
    longint w4;
    longint cr;
    longint wr;
    real ideal;
    real u4;
    real ur;
    real target;
    string nm;
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) begin
      ri_log::error("INT4 perf test runs on Vision-inference only");
      return;
    end
    fork
      prb4.run();
    join_none
    if (part == "a8") begin
      ideal = 128.0 * 256.0 * 256.0 / 512.0;
      target = 90.0;
      nm = "int4_a8_conv1x1_g64";
      timed(shape_a8(1), 1, c4, w4);
      timed(shape_a8(0), 0, cr, wr);
    end else if (part == "a16") begin
      ideal = 128.0 * 128.0 * 128.0 / 128.0;
      target = 85.0;
      nm = "int4_a16_matmul128_g128";
      timed(shape_a16(1), 1, c4, w4);
      timed(shape_a16(0), 1, cr, wr);
    end else begin
      ri_log::error({"int4 perf: unknown +PART=", part});
      return;
    end
    u4 = (c4 == 0) ? 0.0 : 100.0 * ideal / real'(c4);
    ur = (cr == 0) ? 0.0 : 100.0 * ideal / real'(cr);
    $display("PERF %s cycles=%0d util=%0.1f%% target=%0.0f%% weight_bytes=%0d (perf_%s_v)", nm,
             c4, u4, target, w4, (part == "a8") ? "int4_a8" : "int4_a16");
    $display("PERF %s_%s cycles=%0d util=%0.1f%% weight_bytes=%0d (same layer, no target here)",
             nm, (part == "a8") ? "int8_version" : "bf16_version", cr, ur, wr);
    if (u4 < target)
      ri_log::error($sformatf("int4 perf: %s utilization %0.1f%%, below the %0.0f%% target", nm,
                              u4, target));
  endtask
endclass
