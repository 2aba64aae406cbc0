// ri_test_base: common flow of every top-level test. run() resets the block, programs
// the rings and interrupts, runs body() under a cycle watchdog, then checks the memory
// image, records, consumer index and interrupts against the model and prints RESULT.
// Helpers queue DMA and compute descriptors, ring the doorbell (the model executes the
// same descriptors), and wait for the consumer index to reach the producer index.
class ri_test_base;
  ri_env env;
  string name;
  longint max_cycles = 400000;
  longint ext_next = 40'h12_3400_0000;  // data above 4 GiB exercises ext_addr[39:32]
  int spm_next;
  longint ring_base = 40'h00_8000_0000;
  int ring_log2 = 4;
  longint cpl_base = 40'h00_8001_0000;
  int prod;
  int tag_next = 16'h0100;
  bit random_bus = 1;
  bit [DESC_BITS-1:0] pending[$];
  bit pending_irq[$];
  longint t_doorbell;  // core cycle the last doorbell write started
  longint last_blob_ext;  // external address of the last load_blob
  // external addresses of the operands of the last queue_feat (poison tests)
  longint feat_in_ext;
  longint feat_wt_ext;
  longint feat_par_ext;
  longint feat_tbl_ext;
  longint feat_res_ext;
  real    feat_gain = 1.0;  // output magnitude of generated scales (tables see +-gain)
  // INT4 weights (l.wt_int4): the kind of the generated scale table, the slack bytes per
  // block row of it (-1: a random multiple of 8 in 0..32) and the external address of
  // the table's load (feat_sc_ext; a test poisons it with RPOISON bus faults)
  ri_gen_params::scale_kind_e scale_kind = ri_gen_params::SC_NORMAL;
  int     scale_slack = -1;
  longint feat_sc_ext;
  // A fatal error that stops the W channel (errors chapter, W-order FIFO parity) leaves
  // its write burst outstanding: the test that causes it sets this, and the end-of-test
  // check then reports the outstanding count instead of failing on it.
  bit     allow_outstanding;

  function new(ri_env e, string n);
    env  = e;
    name = n;
  endfunction

  virtual task body();
  endtask

  task run();
    bit done = 0;
    if (random_bus) env.acfg.randomize_profile();
    ri_log::info($sformatf("test %s config %s bus: %s", name, CFG_NAME, env.acfg.sprint()));
    env.start();
    fork
      begin
        reset_dut();
        init_regs();
        body();
        final_checks();
        done = 1;
      end
      begin
        longint c0 = env.cycle();
        while (!done && env.cycle() - c0 < max_cycles) @(posedge env.axi_vif.clk);
        if (!done)
          ri_log::error($sformatf(
                        {
                          "watchdog: test not finished after %0d cycles ",
                          "(%0d reads, %0d writes outstanding, %0d R beats)"
                        },
                        max_cycles,
                        env.mon.rd_out,
                        env.mon.wr_out,
                        env.mon.r_beats
                        ));
      end
    join_any
    disable fork;
    ri_log::info($sformatf(
                 "model executed %0d commands, scoreboard checked %0d bytes",
                 env.model.n_cmds,
                 env.sb.n_checked
                 ));
    ri_log::finish();
  endtask

  // ---------------------------------------------------------------- reset and registers
  task reset_dut(int cycles = 20);
    env.axi_vif.rst_n   <= 1'b0;
    env.apb_vif.presetn <= 1'b0;
    env.irq_vif.test_en <= 1'b0;
    env.apb.idle();
    repeat (cycles) @(posedge env.axi_vif.clk);
    @(posedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
    @(posedge env.axi_vif.clk);
    env.axi_vif.rst_n <= 1'b1;
    repeat (10) @(posedge env.axi_vif.clk);
  endtask

  task init_regs(bit stop_on_err = 0);
    env.apb.wr(REG_RING_BASE_LO, ring_base[31:0]);
    env.apb.wr(REG_RING_BASE_HI, 32'(ring_base[39:32]));
    env.apb.wr(REG_RING_SIZE, 32'(ring_log2));
    env.apb.wr(REG_CPL_BASE_LO, cpl_base[31:0]);
    env.apb.wr(REG_CPL_BASE_HI, 32'(cpl_base[39:32]));
    env.apb.wr(REG_IRQ_ENABLE, 32'(1 << IRQ_DONE));
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (stop_on_err << CTRL_STOP_ON_ERR)));
    env.model.set_ring(ring_base, ring_log2, cpl_base);
    env.model.stop_on_err = stop_on_err;
  endtask

  // ---------------------------------------------------------------- allocation
  function longint ext_alloc(int n);
    longint a = ext_next + $urandom_range(3) * 64;
    ext_next = (a + n + 4095) / 4096 * 4096 + 4096 * $urandom_range(1);
    return a;
  endfunction

  // Scratchpad region rounded up to whole words and 16 bytes (parameter records are
  // 16-byte aligned), to 4 KiB past 32 KiB.
  function int spm_round(int n);
    int g = (WBY > 16) ? WBY : 16;
    if (n > 32768) return (n + 4095) / 4096 * 4096;
    return (n + g - 1) / g * g;
  endfunction

  function int spm_alloc(int n);
    int a = spm_next;
    spm_next += spm_round(n);
    if (spm_next > CFG.SPM_BYTES)
      ri_log::error($sformatf("test needs %0d scratchpad bytes", spm_next));
    return a;
  endfunction

  // ---------------------------------------------------------------- descriptors
  function void add(bit [DESC_BITS-1:0] d, bit irq = 0);
    pending.push_back(d);
    pending_irq.push_back(irq);
  endfunction

  function void add_dma(ri_dma_op op);
    op.tag = tag_next++;
    add(op.to_bits());
    env.cov.sample_dma(op, WBY);
  endfunction

  // Loads data (padded to the region size with random bytes) into a word-aligned region.
  function void load_blob(int spm_addr, byte unsigned data[]);
    ri_dma_op     op = new();
    int           n = spm_round(data.size());
    byte unsigned img                        [];
    longint       ea = ext_alloc(n);
    img = new[n];
    foreach (img[i]) img[i] = (i < data.size()) ? data[i] : 8'($urandom);
    env.put_ext(ea, img);
    last_blob_ext = ea;
    op.dir      = 0;
    op.ext_addr = ea;
    op.spm_addr = spm_addr;
    if (n <= 32768) begin
      op.row_bytes = n;
      op.rows      = 1;
    end else begin
      op.row_bytes      = 4096;
      op.rows           = n / 4096;
      op.ext_row_stride = 4096;
      op.spm_row_stride = 4096;
    end
    add_dma(op);
  endfunction

  function void store_blob(int spm_addr, int nbytes);
    ri_dma_op op = new();
    int       n = spm_round(nbytes);
    op.dir      = 1;
    op.ext_addr = ext_alloc(n);
    op.spm_addr = spm_addr;
    if (n <= 32768) begin
      op.row_bytes = n;
      op.rows      = 1;
    end else begin
      op.row_bytes      = 4096;
      op.rows           = n / 4096;
      op.ext_row_stride = 4096;
      op.spm_row_stride = 4096;
    end
    add_dma(op);
  endfunction

  // Writes the pending descriptors into the ring, rings the doorbell once and lets the
  // model execute them. The last one gets irq_en when irq_last is set.
  task submit(bit irq_last = 1);
    int n = pending.size();
    if (n >= (1 << ring_log2)) ri_log::error("more descriptors than ring slots");
    for (int i = 0; i < n; i++) begin
      bit [DESC_BITS-1:0] d = pending[i];
      if (pending_irq[i] || (irq_last && i == n - 1)) d[8] = 1'b1;
      env.put_ext_bits(ring_base + 64 * ((prod + i) & ((1 << ring_log2) - 1)), d);
    end
    prod = (prod + n) & 16'hFFFF;
    pending.delete();
    pending_irq.delete();
    env.model.doorbell(prod);
    // timed from the start of the doorbell write (the APB transfer ends only after the
    // core domain has taken it)
    t_doorbell = env.cycle();
    env.apb.wr(REG_RING_PROD, 32'(prod));
  endtask

  // Polls RING_CONS until it reaches the producer index.
  task wait_done(longint timeout = 300000);
    bit     [31:0] cons;
    longint        c0 = env.cycle();
    forever begin
      env.apb.rd(REG_RING_CONS, cons);
      if (cons[15:0] == prod[15:0]) break;
      if (env.cycle() - c0 > timeout) begin
        ri_log::error($sformatf(
                      "RING_CONS %0d did not reach %0d within %0d cycles", cons[15:0], prod, timeout
                      ));
        break;
      end
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    // let the last B responses and the interrupt settle
    repeat (50) @(posedge env.axi_vif.clk);
  endtask

  // ---------------------------------------------------------------- final checks
  task final_checks();
    bit [31:0] v;
    env.apb.rd(REG_RING_CONS, v);
    if (v[15:0] != env.model.cons[15:0])
      ri_log::error($sformatf("RING_CONS %0d, model %0d", v[15:0], env.model.cons));
    if (env.mon.outstanding() != 0 && allow_outstanding)
      ri_log::info($sformatf("%0d AXI transactions outstanding at the end (W channel stopped)",
                             env.mon.outstanding()));
    else if (env.mon.outstanding() != 0)
      ri_log::error($sformatf(
                    "%0d AXI transactions still outstanding at the end", env.mon.outstanding()));
    env.sb.check_all();
    // done interrupt: level until cleared by W1C
    if (env.model.n_irq_done > 0) begin
      if (!env.irqm.level(0)) ri_log::error("irq_done not high at the end");
      env.apb.rd(REG_IRQ_STATUS, v);
      if (!v[IRQ_DONE]) ri_log::error($sformatf("IRQ_STATUS %08h without DONE", v));
      env.apb.wr(REG_IRQ_STATUS, 32'(1 << IRQ_DONE));
      repeat (40) @(posedge env.axi_vif.clk);
      if (env.irqm.level(0)) ri_log::error("irq_done still high after IRQ_STATUS.DONE was cleared");
    end
    ri_log::info($sformatf(
                 "AXI: %0d reads (peak %0d outstanding), %0d writes (peak %0d)",
                 env.axi.n_rd,
                 env.mon.rd_peak,
                 env.axi.n_wr,
                 env.mon.wr_peak
                 ));
  endtask

  // ---------------------------------------------------------------- INT4 scales
  // Lets a test rewrite the generated scale table of an INT4 layer (tbl[b*scale_pitch +
  // 8*g + 2*r] is the scale of channel 4b + r, group g) before it is loaded.
  virtual function void scale_hook(ri_layer l, ref byte unsigned tbl[]);
  endfunction

  // The scale table of INT4 layer l: generated (scale_kind, scale_slack), hooked, placed
  // on a 256-byte boundary (l.scale_base = address / 256, l.scale_pitch set) and queued
  // as a DMA load; feat_sc_ext is the load's external address.
  function void queue_scales(ri_layer l);
    byte unsigned tbl[];
    int           sa;
    int           slack = (scale_slack >= 0) ? scale_slack : 8 * $urandom_range(4);
    ri_gen_params::gen_scales(l, scale_kind, slack, tbl);
    scale_hook(l, tbl);
    spm_next = (spm_next + 255) / 256 * 256;
    sa = spm_alloc(tbl.size());
    l.scale_base = sa / 256;
    load_blob(sa, tbl);
    feat_sc_ext = last_blob_ext;
  endfunction

  // ---------------------------------------------------------------- layers
  // Places a layer in the scratchpad, generates its operands and queues the whole flow:
  // DMA loads of activations, weights, parameters and the output region (so every lane
  // the block reads or partly writes holds a defined value), the compute command and the
  // DMA store of the output region. Returns the layer with its addresses filled in.
  function ri_layer queue_layer(ri_layer l, ri_gen_wmat::sparsity_e sp, bit do_store = 1);
    ri_wmat       w;
    byte unsigned act                               [];
    byte unsigned img                               [];
    byte unsigned par                               [];
    byte unsigned outi                              [];
    int           tiles;
    int           vbytes;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp, 0,
                         0, l.wt_int4);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    // INT4 weights: binary32 accumulators, so FP32 bias and scale records
    if (l.wt_int4) ri_gen_params::gen_fp(l.out_c, DT_BF16, l.out_fmt, feat_mag(l), par);
    else ri_gen_params::gen(l.out_c, l.kdim(), par);
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    outi = new[out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    l.in_base      = spm_alloc(act_n);
    l.wt_base      = spm_alloc(img.size());
    l.param_base   = spm_alloc(par.size());
    l.out_base     = spm_alloc(out_n);
    l.wt_tiles     = tiles;
    l.wt_val_bytes = vbytes;
    l.tag          = tag_next++;
    load_blob(l.in_base, act);
    load_blob(l.wt_base, img);
    load_blob(l.param_base, par);
    if (l.wt_int4) queue_scales(l);
    load_blob(l.out_base, outi);
    // a defined guard after the last region: a unit may read whole words (or a prefetch
    // word) past the end of an operand, and the RAMs start random
    begin
      byte unsigned guard[];
      guard = new[4 * WBY];
      load_blob(spm_alloc(4 * WBY), guard);
    end
    add(l.to_bits());
    if (do_store) store_blob(l.out_base, out_n);
    ri_log::info($sformatf("layer %s sparsity %s", l.sprint(), ri_gen_wmat::name(sp)));
    return l;
  endfunction

  function void sample_layer(ri_layer l, ri_gen_wmat::sparsity_e sp);
    env.cov.sample_layer(l, int'(sp), env.model);
  endfunction

  // ---------------------------------------------------------------- feature layers
  // BF16 values for a tensor region of n bytes (two bytes per element).
  static function void fill_bf16(ref byte unsigned b[], input int special_pct);
    for (int i = 0; i + 1 < b.size(); i += 2) begin
      bit [15:0] v = ri_gen_wmat::bf_val(special_pct);
      b[i] = v[7:0];
      b[i+1] = v[15:8];
    end
  endfunction

  // FP8 values of format e5m2 for a tensor region (one byte per element).
  static function void fill_fp8(ref byte unsigned b[], input int special_pct, input bit e5m2);
    foreach (b[i]) b[i] = ri_gen_wmat::fp8_val(e5m2, special_pct);
  endfunction

  // Typical accumulator (or pooled value) magnitude, for the generated scales.
  function real feat_mag(ri_layer l);
    real n;
    if (l.is_pool()) n = (l.mode == POOL_GAVG) ? l.in_h * l.in_w : l.kh * l.kw;
    else n = (l.mode == MODE_DEPTHWISE) ? l.kh * l.kw : l.kh * l.kw * l.in_c / 2.0 + 1;
    if (l.is_pool() && l.mode == POOL_MAX) return (l.dtype == DT_BF16) ? 16.0 : 100.0;
    if (l.is_pool()) return ((l.dtype == DT_BF16) ? 8.0 : 70.0) * $sqrt(n);
    // FP8 values of fp8_normal (magnitude 1/8 .. 8)
    if (l.fp8) return 8.0 * $sqrt(n);
    // INT4 weights (-8..7, rms about 4.8) times normal scales (rms about 0.85)
    if (l.wt_int4) return ((l.dtype == DT_BF16) ? 30.0 : 300.0) * $sqrt(n);
    return ((l.dtype == DT_BF16) ? 40.0 : 5000.0) * $sqrt(n);
  endfunction

  // Lets a test rewrite the generated weights and input tensor of queue_feat before they
  // are encoded and loaded.
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
  endfunction

  // Like queue_layer for every operand type, output format, residual, activation table
  // and pool command: generates the operands (w_in, when given, replaces the generated
  // weights), loads them, the parameter records (and the table after them), the
  // residual tensor and the output region, queues the command and the store.
  function ri_layer queue_feat(ri_layer l, ri_gen_wmat::sparsity_e sp, int special_pct = 0,
                               ri_gen_params::pwl_kind_e pk = ri_gen_params::PWL_SIGMOID,
                               bit do_store = 1, ri_wmat w_in = null);
    ri_wmat       w = w_in;
    byte unsigned act[];
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned tbl[];
    byte unsigned res[];
    byte unsigned outi[];
    byte unsigned guard[];
    int           tiles = 0;
    int           vbytes = 0;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    bit           dw = !l.is_pool() && l.mode == MODE_DEPTHWISE;
    real          mag = feat_mag(l) / feat_gain;
    if (!l.is_pool() && w == null && l.fp8)
      w = ri_gen_wmat::gen_fp8(l.out_c, l.kh * l.kw, l.cp(), l.in_c, dw, sp, l.wt_e5m2,
                               special_pct);
    if (!l.is_pool() && w == null)
      w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, dw, sp, l.dtype, special_pct,
                           !l.is_pool() && l.wt_int4);
    if (l.dtype == DT_INT8 && l.out_fmt == 0 && !l.fp8 && !l.out_fp8 &&
        !(l.wt_int4 && !l.is_pool())) begin
      ri_gen_params::gen(l.out_c, l.kdim(), par);
      if (l.is_pool()) begin
        // average: the reciprocal of the window size, mult / 2^30
        int n = (l.mode == POOL_GAVG) ? l.in_h * l.in_w : l.kh * l.kw;
        for (int c = 0; c < l.out_c; c++) begin
          ri_gen_params::put32(par, 16 * c, 32'($urandom_range(n) - n / 2));
          ri_gen_params::put32(par, 16 * c + 4, 32'((64'd1 << 30) / n));
          par[16 * c + 8] = 30;
        end
      end
    end else begin
      // INT4 weights: binary32 accumulators, FP32 bias and scale whatever dtype
      // FP8 operands: binary32 accumulators; FP8 output: the BF16-output record
      ri_gen_params::gen_fp(l.out_c, l.fp_acc(), l.bf_rec(), mag, par);
      if (l.is_pool()) begin
        int n = (l.mode == POOL_GAVG) ? l.in_h * l.in_w : l.kh * l.kw;
        for (int c = 0; c < l.out_c; c++)
          ri_gen_params::put32(par, 16 * c + 4, ri_fp::from_real(
                               feat_gain * ((l.mode == POOL_MAX) ? 0.25 : 1.0 / n)));
      end
    end
    if (l.residual_en && l.out_fmt == 0 && !l.out_fp8)
      ri_gen_params::gen_residual(par, l.out_c);
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    if (l.dtype == DT_BF16) fill_bf16(act, special_pct);
    if (l.fp8) fill_fp8(act, special_pct, l.act_e5m2);
    // FP8 padding channels: positive normal values (finite, and a product with their +0
    // weight is +0 whether the window reads them or not)
    if (l.fp8 && !l.is_pool())
      for (int y = 0; y < l.in_h; y++)
        for (int x = 0; x < l.in_w; x++)
          for (int c = l.in_c; c < l.cp(); c++)
            act[y * l.in_row_pitch + x * l.in_pix_pitch + c] =
                ri_gen_wmat::fp8_normal(l.act_e5m2) & 8'h7F;
    // Padding channels (in_c .. Cp-1) are read by the window and meet zero weights (stored
    // in dense tiles): they hold finite normal values, since whether the window reads
    // them or zeroes them is not specified and 0 * inf would be NaN.
    if (l.dtype == DT_BF16 && !l.is_pool())
      for (int y = 0; y < l.in_h; y++)
        for (int x = 0; x < l.in_w; x++)
          for (int c = l.in_c; c < l.cp(); c++) begin
            int a = y * l.in_row_pitch + x * l.in_pix_pitch + 2 * c;
            bit [15:0] v = ri_gen_wmat::bf_normal();
            act[a] = v[7:0];
            act[a + 1] = v[15:8];
          end
    feat_hook(l, w, act);
    if (!l.is_pool())
      ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes, dw ? l.cp() : 0);
    outi = new[out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    l.in_base = spm_alloc(act_n);
    if (!l.is_pool()) l.wt_base = spm_alloc(img.size());
    l.param_base = spm_alloc(par.size() + ((l.act == ACT_PWL) ? 512 : 0));
    if (l.residual_en) l.res_base = spm_alloc(out_n);
    l.out_base = spm_alloc(out_n);
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    l.tag = tag_next++;
    load_blob(l.in_base, act);
    feat_in_ext = last_blob_ext;
    if (!l.is_pool()) begin
      load_blob(l.wt_base, img);
      feat_wt_ext = last_blob_ext;
    end
    if (l.act == ACT_PWL) begin
      ri_gen_params::gen_pwl(pk, l.bf_rec(), tbl);
      par = {par, tbl};
    end
    load_blob(l.param_base, par);
    feat_par_ext = last_blob_ext;
    feat_tbl_ext = last_blob_ext + 16 * l.out_c;
    if (!l.is_pool() && l.wt_int4) queue_scales(l);
    if (l.residual_en) begin
      res = new[out_n];
      foreach (res[i]) res[i] = 8'($urandom);
      if (l.out_fmt) fill_bf16(res, special_pct);
      if (l.out_fp8) fill_fp8(res, special_pct, l.out_e5m2);
      load_blob(l.res_base, res);
      feat_res_ext = last_blob_ext;
    end
    load_blob(l.out_base, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    add(l.to_bits());
    if (do_store) store_blob(l.out_base, out_n);
    ri_log::info($sformatf("feature layer %s sparsity %s special %0d%%%s%s", l.sprint(),
                           ri_gen_wmat::name(sp), special_pct,
                           (l.act == ACT_PWL) ? {" table ", ri_gen_params::pwl_name(pk)} : "",
                           l.wt_int4 ? {" scales ", ri_gen_params::scale_name(scale_kind)} :
                           ""));
    return l;
  endfunction

  function void sample_feat(ri_layer l, int sp, int pk = -1);
    env.cov.sample_feat(l, sp, pk, env.model);
  endfunction
endclass
