// ri_test_perf_pool: pooling throughput of the post-processor with the operands in the
// scratchpad (Vision-inference; target at least 80 % of 16 input elements per cycle, one
// element per post-processor lane and cycle). +POOL=max: 3 x 3 stride-2 maximum pooling
// with one row and column of padding of a 32 x 32 map of 64 channels (16 x 16 outputs);
// +POOL=avg: 3 x 3 stride-2 average pooling of the same map with the same padding
// (padding positions add pad_value); +POOL=gap: global average pooling of the same map
// (one output per channel). +DTYPE=int8 (default) or bf16: the element type, the output
// format equal (BF16 sums are binary32 additions in the numerics chapter's order).
// The measure: input elements consumed = the sum over every output element (pixel and
// channel) of the window positions that lie inside the input (padding positions read
// nothing; global average: every element of the map once: 32*32*64 = 65536), divided by
// the pool command's cycles from its dispatch (rise of the
// command processor's busy flag, probe p_busy) to the address phase of its completion
// record (AXI monitor). The input, parameters and output region are loaded first; the
// pool command is then submitted alone (no other command runs while it executes). The
// output is stored and compared with the model. Fails below the target.
class ri_test_perf_pool extends ri_test_base;
  localparam real TARGET_PCT = 80.0;
  localparam real LANES = 16.0;

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 2000000;
  endfunction

  // Input elements the pooling of l consumes (see the header).
  static function longint consumed(ri_layer l);
    longint n = 0;
    if (l.mode == POOL_GAVG) return longint'(l.in_h) * l.in_w * l.in_c;
    for (int oy = 0; oy < l.out_h; oy++)
      for (int ox = 0; ox < l.out_w; ox++)
        for (int ky = 0; ky < l.kh; ky++)
          for (int kx = 0; kx < l.kw; kx++) begin
            int iy = oy * l.stride - l.pad_top + ky;
            int ix = ox * l.stride - l.pad_left + kx;
            if (iy >= 0 && ix >= 0 && iy < l.in_h && ix < l.in_w) n += l.in_c;
          end
    return n;
  endfunction

  virtual task body();
    ri_layer l = new();
    string kind = "max";
    string dts = "int8";
    int ein;
    bit [DESC_BITS-1:0] cmd;
    longint ca;
    longint t_rec = -1;
    longint t_disp = -1;
    longint cycles;
    longint n_el;
    real rate;
    real pct;
    void'($value$plusargs("POOL=%s", kind));
    void'($value$plusargs("DTYPE=%s", dts));
    env.acfg.ideal();
    if (CFG.NUM_LANES != 16) ri_log::error("pool perf test runs on Vision-inference only");
    if (kind != "max" && kind != "avg" && kind != "gap") ri_log::error({"unknown +POOL=", kind});
    if (dts != "int8" && dts != "bf16") ri_log::error({"unknown +DTYPE=", dts});
    ein = (dts == "bf16") ? 2 : 1;
    l.opcode = OP_POOL;
    l.dtype = (dts == "bf16") ? DT_BF16 : DT_INT8;
    l.out_fmt = l.dtype;
    l.pad_value = (dts == "bf16") ? ri_gen_wmat::bf_normal() : 8'($urandom_range(255));
    l.in_h = 32;
    l.in_w = 32;
    l.in_c = 64;
    l.out_c = 64;
    l.in_pix_pitch = 64 * ein;
    l.in_row_pitch = 64 * ein * 32;
    if (kind == "max" || kind == "avg") begin
      l.mode = (kind == "max") ? POOL_MAX : POOL_AVG;
      l.kh = 3;
      l.kw = 3;
      l.stride = 2;
      l.pad_top = 1;
      l.pad_left = 1;
      l.out_h = ri_layer::out_dim(32, 1, 1, 3, 2);
      l.out_w = l.out_h;
    end else begin
      l.mode = POOL_GAVG;
      l.out_h = 1;
      l.out_w = 1;
    end
    l.out_pix_pitch = 64 * ein;
    l.out_row_pitch = 64 * ein * l.out_w;
    spm_next = 0;
    l = queue_feat(l, ri_gen_wmat::SP_DENSE, 0, ri_gen_params::PWL_SIGMOID, 0);
    cmd = pending.pop_back();
    void'(pending_irq.pop_back());
    submit(0);
    wait_done();
    env.prb.clear();
    add(cmd);
    ca = cpl_base + 32 * (prod & ((1 << ring_log2) - 1));
    submit(0);
    wait_done();
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].bytes.exists(ca)) t_rec = env.mon.wr_log[i].t_aw;
    foreach (env.prb.busy_rise_t[i])
      if (env.prb.busy_rise_t[i] >= t_doorbell && t_disp < 0) t_disp = env.prb.busy_rise_t[i];
    if (t_rec < 0) ri_log::error("perf_pool: completion record of the pool command not seen");
    if (t_disp < 0) ri_log::error("perf_pool: dispatch of the pool command not seen (p_busy)");
    cycles = (t_rec < 0 || t_disp < 0 || t_rec <= t_disp) ? 0 : t_rec - t_disp;
    n_el = consumed(l);
    rate = (cycles == 0) ? 0.0 : real'(n_el) / real'(cycles);
    pct = 100.0 * rate / LANES;
    sample_feat(l, -1);
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    wait_done();
    $display("PERF pool_%s_%s elements=%0d cycles=%0d rate=%0.2f/cycle util=%0.1f%% target=%0.0f%% %s",
             kind, dts, n_el, cycles, rate, pct, TARGET_PCT, "(make test, perf_pool_*_v)");
    if (pct < TARGET_PCT)
      ri_log::error($sformatf("perf_pool: %s %s pooling at %0.1f%% of %0.0f elements per cycle, %s",
                              dts, kind, pct, LANES, "below the 80% target"));
  endtask
endclass
