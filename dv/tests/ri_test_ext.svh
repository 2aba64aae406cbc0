// ri_test_ext: band-streaming compute commands (ext_io) end to end against the reference
// model. Per layer: both buffer pairs are first loaded with random bytes (so every lane
// the block reads or partly writes is defined), then the weights, parameter records (and
// table) and residual; the input tensor is placed in external memory at any alignment;
// the compute command runs with its input and output in external memory; DMA stores of
// both buffer pairs follow. The scoreboard thus checks the output rows in external memory
// (and that no byte between rows is written), the record, and exactly what the band
// stages left in the buffers. PERF_BAR_* are read over APB before and after each command;
// their advances are printed and sampled into cg_band with the band count and halo rows.
// Bus: fixed 200-cycle read and write latency, reordering across IDs, interleaved read
// beats on some seeds, random ready backpressure and valid gaps.
// Model self-check (no DUT involved): each layer's expected external output is compared
// with a resident run of the same layer in a second model instance, each buffer's final
// content with the rows of the last band that used it (derived here from the band
// geometry), and nz_macs with the per-band pixel-group count.
// Plusargs: those of ri_test_feat_layer (+DTYPE, +OUT, +ACT, +PWL, +RES, +MODE, +K,
// +STRIDE, +DIL, +PAD, +SPARSITY, +LAYERS, +MAXHW, +MAXC, +MAXM), +BAND=one|short|single|
// any|mix, +BANDROWS=<n>, +MINBANDS=<n> (bands per layer at least), +RANDFEAT=1 (operand
// type, output format, residual and activation drawn per layer), +POISON=1 (RPOISON on
// one 64-bit lane of the external input tensor: its band loads, halo rows included,
// carry the poison to the outputs; the record must be POISONED with class RPOISON).
class ri_test_ext extends ri_test_feat_layer;
  localparam logic [11:0] REG_PERF_BAR_LOAD = 12'h0D0;
  localparam logic [11:0] REG_PERF_BAR_IN = 12'h0D4;
  localparam logic [11:0] REG_PERF_BAR_OUT = 12'h0D8;
  localparam logic [11:0] REG_PERF_BAR_STORE = 12'h0DC;
  string  bands = "mix";
  bit     rand_feat = 0;
  bit     store_bufs = 1;
  bit     self_check = 1;
  bit     poison = 0;
  int     fix_bufs_first = -1;  // 0/1 pins the buffer pairs below (1) or above the operands
  bit     align_res = 0;        // weights, parameters and residual on 256-byte boundaries
  longint bar_delta[4];  // advances of the barrier counters over the last command
  byte unsigned last_act[];  // external input tensor of the last queue_ext

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    max_cycles = 1500000;
    bus_200();
  endfunction

  // 200-cycle memory with reordering and backpressure.
  function void bus_200();
    env.acfg.rd_lat_min = 200;
    env.acfg.rd_lat_max = 200;
    env.acfg.wr_lat_min = 200;
    env.acfg.wr_lat_max = 200;
    env.acfg.ar_bp_pct = $urandom_range(30, 5);
    env.acfg.aw_bp_pct = $urandom_range(30, 5);
    env.acfg.w_bp_pct = $urandom_range(30, 5);
    env.acfg.r_gap_pct = $urandom_range(20, 5);
    env.acfg.b_gap_pct = $urandom_range(20, 5);
    env.acfg.r_interleave = $urandom_range(1);
    env.acfg.reorder = 1;
  endfunction

  function void read_ext_args();
    int br = -1;
    read_args();
    void'($value$plusargs("BAND=%s", bands));
    void'($value$plusargs("BANDROWS=%d", br));
    void'($value$plusargs("MINBANDS=%d", g.min_bands));
    void'($value$plusargs("RANDFEAT=%d", rand_feat));
    void'($value$plusargs("POISON=%d", poison));
    g.band_kind = ri_gen_layer::band_from_name(bands);
    g.fix_band_rows = br;
  endfunction

  // ---------------------------------------------------------------- scratchpad regions
  // Exact regions (multiples of 256 bytes) in rows of 256 bytes: load_blob and
  // store_blob round large regions up to 4 KiB, which would pass a buffer's end.
  function void load_exact(int spm_addr, byte unsigned data[]);
    ri_dma_op op = new();
    longint ea = ext_alloc(data.size());
    env.put_ext(ea, data);
    op.dir = 0;
    op.ext_addr = ea;
    op.spm_addr = spm_addr;
    op.row_bytes = 256;
    op.rows = data.size() / 256;
    op.ext_row_stride = 256;
    op.spm_row_stride = 256;
    add_dma(op);
  endfunction

  function void store_exact(int spm_addr, int n);
    ri_dma_op op = new();
    op.dir = 1;
    op.ext_addr = ext_alloc(n);
    op.spm_addr = spm_addr;
    op.row_bytes = 256;
    op.rows = n / 256;
    op.ext_row_stride = 256;
    op.spm_row_stride = 256;
    add_dma(op);
  endfunction

  // ---------------------------------------------------------------- one layer
  // Generates the operands of a band-streaming layer (l from ri_gen_layer::make() and
  // make_band()), places weights, parameters, residual and the buffer pairs in the
  // scratchpad and the tensors in external memory, queues the loads, the command and
  // (store_bufs) the stores of both buffer pairs. Returns l with its addresses.
  function ri_layer queue_ext(ri_layer l, ri_gen_wmat::sparsity_e sp, int special_pct = 0,
                              ri_gen_params::pwl_kind_e pk = ri_gen_params::PWL_SIGMOID);
    ri_wmat       w;
    byte unsigned act[];
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned tbl[];
    byte unsigned res[];
    byte unsigned ibi[];
    byte unsigned obi[];
    byte unsigned guard[];
    int           tiles = 0;
    int           vbytes = 0;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    bit           dw = l.mode == MODE_DEPTHWISE;
    bit           bufs_first = (fix_bufs_first >= 0) ? fix_bufs_first : $urandom_range(1);
    real          mag = feat_mag(l) / feat_gain;
    int           guard_a;
    if (l.fp8) w = ri_gen_wmat::gen_fp8(l.out_c, l.kh * l.kw, l.cp(), l.in_c, dw, sp, l.wt_e5m2,
                                        special_pct);
    else w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, dw, sp, l.dtype, special_pct);
    if (l.dtype == DT_INT8 && l.out_fmt == 0 && !l.fp8 && !l.out_fp8)
      ri_gen_params::gen(l.out_c, l.kdim(), par);
    else ri_gen_params::gen_fp(l.out_c, l.fp_acc(), l.bf_rec(), mag, par);
    if (l.residual_en && l.out_fmt == 0 && !l.out_fp8) ri_gen_params::gen_residual(par, l.out_c);
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    if (l.dtype == DT_BF16) fill_bf16(act, special_pct);
    if (l.fp8) fill_fp8(act, special_pct, l.act_e5m2);
    // FP8 padding channels: positive normal values
    if (l.fp8)
      for (int y = 0; y < l.in_h; y++)
        for (int x = 0; x < l.in_w; x++)
          for (int c = l.in_c; c < l.cp(); c++)
            act[y * l.in_row_pitch + x * l.in_pix_pitch + c] =
                ri_gen_wmat::fp8_normal(l.act_e5m2) & 8'h7F;
    // padding channels meet zero weights: finite normal values (0 * inf would be NaN)
    if (l.dtype == DT_BF16)
      for (int y = 0; y < l.in_h; y++)
        for (int x = 0; x < l.in_w; x++)
          for (int c = l.in_c; c < l.cp(); c++) begin
            int a = y * l.in_row_pitch + x * l.in_pix_pitch + 2 * c;
            bit [15:0] v = ri_gen_wmat::bf_normal();
            act[a] = v[7:0];
            act[a + 1] = v[15:8];
          end
    feat_hook(l, w, act);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes, dw ? l.cp() : 0);
    // scratchpad: the buffer pairs below or above the resident operands
    spm_next = 0;
    if (bufs_first) g.place_bufs(l, spm_next);
    if (align_res) spm_next = (spm_next + 255) / 256 * 256;
    l.wt_base = spm_alloc(img.size());
    if (align_res) spm_next = (spm_next + 255) / 256 * 256;
    l.param_base = spm_alloc(par.size() + ((l.act == ACT_PWL) ? 512 : 0));
    if (align_res) spm_next = (spm_next + 255) / 256 * 256;
    if (l.residual_en) l.res_base = spm_alloc(out_n);
    if (!bufs_first) g.place_bufs(l, spm_next);
    guard_a = spm_alloc(4 * WBY);
    // external tensors at any alignment; the output region is not written beforehand
    l.ext_in = ext_alloc(act_n + 256) + g.ext_in_off;
    env.put_ext(l.ext_in, act);
    feat_in_ext = l.ext_in;
    l.ext_out = ext_alloc(out_n + 256) + g.ext_out_off;
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    l.tag = tag_next++;
    last_act = act;
    ibi = new[512 * l.in_buf_size];
    foreach (ibi[i]) ibi[i] = 8'($urandom);
    obi = new[512 * l.out_buf_size];
    foreach (obi[i]) obi[i] = 8'($urandom);
    if (l.out_fmt) fill_bf16(obi, 0);
    load_exact(int'(l.ib(0)), ibi);
    load_exact(int'(l.ob(0)), obi);
    load_blob(l.wt_base, img);
    feat_wt_ext = last_blob_ext;
    if (l.act == ACT_PWL) begin
      ri_gen_params::gen_pwl(pk, l.bf_rec(), tbl);
      par = {par, tbl};
    end
    load_blob(l.param_base, par);
    feat_par_ext = last_blob_ext;
    feat_tbl_ext = last_blob_ext + 16 * l.out_c;
    if (l.residual_en) begin
      res = new[out_n];
      foreach (res[i]) res[i] = 8'($urandom);
      if (l.out_fmt) fill_bf16(res, special_pct);
      if (l.out_fp8) fill_fp8(res, special_pct, l.out_e5m2);
      load_blob(l.res_base, res);
      feat_res_ext = last_blob_ext;
    end
    guard = new[4 * WBY];
    load_blob(guard_a, guard);
    add(l.to_bits());
    if (store_bufs) begin
      store_exact(int'(l.ib(0)), 512 * l.in_buf_size);
      store_exact(int'(l.ob(0)), 512 * l.out_buf_size);
    end
    ri_log::info($sformatf("ext layer %s sparsity %s special %0d%%%s", l.sprint(),
                           ri_gen_wmat::name(sp), special_pct,
                           (l.act == ACT_PWL) ? {" table ", ri_gen_params::pwl_name(pk)} : ""));
    return l;
  endfunction

  // ---------------------------------------------------------------- barrier counters
  task read_bars(output longint v[4]);
    bit [31:0] x;
    env.apb.rd(REG_PERF_BAR_LOAD, x);
    v[0] = x;
    env.apb.rd(REG_PERF_BAR_IN, x);
    v[1] = x;
    env.apb.rd(REG_PERF_BAR_OUT, x);
    v[2] = x;
    env.apb.rd(REG_PERF_BAR_STORE, x);
    v[3] = x;
  endtask

  // Advances of the counters from b0 to b1 (32-bit, wrapping).
  function void bar_advance(longint b0[4], longint b1[4]);
    foreach (bar_delta[i]) bar_delta[i] = (b1[i] - b0[i]) & 64'hFFFF_FFFF;
  endfunction

  // ---------------------------------------------------------------- model self-check
  // The record of the model's command with tag t.
  function bit model_rec(int t, output cpl_rec_t r);
    foreach (env.model.exp_cpl[i])
      if (env.model.exp_cpl[i].rec.tag == 16'(t)) begin
        r = env.model.exp_cpl[i].rec;
        return 1;
      end
    return 0;
  endfunction

  // Runs layer l resident in a second model (a 1 MiB scratchpad image with the first
  // model's resident operands) and compares: its outputs with the external output rows
  // the first model expects, the buffers' final content with the last band of each, and
  // nz_macs with the band-streaming pixel-group count. Layers with poison are not checked.
  function void check_model(ri_layer l, const ref byte unsigned act[]);
    ri_ref_model m2 = new(CFG, env.mem, env.errs);
    ri_layer lr = new();
    cpl_rec_t r;
    cpl_rec_t rx;
    ri_exp_cpl_s c;
    int big = 1 << 20;
    int in_a = big / 2;
    int out_a = 3 * big / 4;
    int nbad = 0;
    int rowb = l.out_w * l.out_pix_pitch;
    int nb = l.n_bands();
    longint nnz;
    longint exp_nz = 0;
    m2.spm = new[big];
    m2.spm_pois = new[big];
    m2.spm_def = new[big];
    for (int i = 0; i < big; i++) begin
      m2.spm[i] = (i < CFG.SPM_BYTES) ? env.model.spm[i] : 8'h0;
      m2.spm_pois[i] = (i < CFG.SPM_BYTES) ? env.model.spm_pois[i] : 1'b0;
      m2.spm_def[i] = (i < CFG.SPM_BYTES) ? env.model.spm_def[i] : 1'b1;
    end
    // the input tensor, and defined bytes around it (whole lanes are read)
    for (int i = -64; i < act.size() + 64; i++) begin
      m2.spm[in_a + i] = (i >= 0 && i < act.size()) ? act[i] : 8'h0;
      m2.spm_pois[in_a + i] = 0;
      m2.spm_def[in_a + i] = 1;
    end
    lr.from_bits(l.to_bits());
    lr.ext_io = 0;
    lr.in_buf = 0;
    lr.in_buf_size = 0;
    lr.out_buf = 0;
    lr.out_buf_size = 0;
    lr.band_rows = 0;
    lr.in_base = in_a;
    lr.out_base = out_a;
    r = '0;
    c.check_detail = 1;
    c.check_class = 1;
    m2.exec_compute(lr.to_bits(), 0, r, c);
    if (r.status != CPL_OK) begin
      ri_log::error($sformatf("model self-check: resident run of the layer status %0d",
                              r.status));
      return;
    end
    // external output rows
    for (int y = 0; y < l.out_h; y++)
      for (int i = 0; i < rowb; i++) begin
        longint unsigned ea = (l.ext_out + longint'(y) * l.out_row_pitch + i) &
                              40'hFF_FFFF_FFFF;
        bit [7:0] v = m2.spm[out_a + y * l.out_row_pitch + i];
        if (!env.model.exp_wr.exists(ea) || env.model.exp_wr[ea] != v || env.model.exp_wr_pois[ea])
          if (++nbad <= 5)
            ri_log::error($sformatf(
                "model self-check: output row %0d byte %0d: band model %s, resident %02h", y,
                i, env.model.exp_wr.exists(ea) ? $sformatf("%02h", env.model.exp_wr[ea]) :
                "no write", v));
      end
    // last band of each buffer
    for (int b = 0; b < 2; b++) begin
      int n;
      n = -1;
      for (int k = 0; k < nb; k++) if (k % 2 == b) n = k;
      if (n < 0) continue;
      for (int y = l.band_r0(n); y < l.band_r1(n); y++)
        for (int i = 0; i < l.in_w * l.in_pix_pitch; i++)
          if (env.model.spm[l.ib(b) + (y - l.band_r0(n)) * l.in_row_pitch + i] !=
              act[y * l.in_row_pitch + i])
            if (++nbad <= 5)
              ri_log::error($sformatf("model self-check: input buffer %0d row %0d byte %0d", b,
                                      y, i));
      for (int y = l.band_y0(n); y < l.band_y0(n) + l.band_nrows(n); y++)
        for (int i = 0; i < rowb; i++)
          if (env.model.spm[l.ob(b) + (y - l.band_y0(n)) * l.out_row_pitch + i] !=
              m2.spm[out_a + y * l.out_row_pitch + i])
            if (++nbad <= 5)
              ri_log::error($sformatf("model self-check: output buffer %0d row %0d byte %0d",
                                      b, y, i));
    end
    // nz_macs: the same non-zeros once per pixel group, pixel groups per band
    nnz = {r.nz_macs_hi, r.nz_macs_lo} /
          (longint'((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES) * CFG.NUM_LANES);
    for (int n = 0; n < nb; n++)
      exp_nz += longint'((l.band_nrows(n) * l.out_w + CFG.NUM_LANES - 1) / CFG.NUM_LANES) *
                nnz * CFG.NUM_LANES;
    if (!model_rec(l.tag, rx)) ri_log::error("model self-check: no record of the layer");
    else if ({rx.nz_macs_hi, rx.nz_macs_lo} != exp_nz)
      ri_log::error($sformatf("model self-check: nz_macs %0d, expected %0d",
                              {rx.nz_macs_hi, rx.nz_macs_lo}, exp_nz));
    if (nbad == 0)
      ri_log::info($sformatf("model self-check: %0d bands agree with the resident run", nb));
  endfunction

  // ---------------------------------------------------------------- flow
  // Draws a layer with at least min_bands bands (out_h >= min_bands) and makes it a
  // band-streaming one.
  function void draw_ext(output ri_layer l);
    for (int t = 0; t < 50; t++) begin
      draw(l);
      if (l.out_h >= g.min_bands && (g.band_kind != ri_gen_layer::BAND_SHORT || l.out_h >= 3))
        break;
    end
    g.make_band(l);
  endfunction

  // One layer: queued with its operands, run, counters read around it, self-checked.
  task run_ext_layer(int i);
    ri_layer                  l;
    ri_gen_wmat::sparsity_e   sp;
    ri_gen_params::pwl_kind_e pk;
    longint                   b0[4];
    longint                   b1[4];
    sp = (sps == "mix") ? ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1)) :
        ri_gen_wmat::from_name(sps);
    pk = (pwls == "mix") ? ri_gen_params::pwl_kind_e'(i % ri_gen_params::PWL_NUM) :
        ri_gen_params::pwl_from_name(pwls);
    g.fix_act = act_code(acts);
    if (rand_feat) begin
      g.dtype = $urandom_range(1);
      g.out_fmt = $urandom_range(1);
      g.residual = $urandom_range(1);
      g.fix_act = $urandom_range(3);
      pk = ri_gen_params::pwl_kind_e'($urandom_range(ri_gen_params::PWL_NUM - 1));
    end
    draw_ext(l);
    l = queue_ext(l, sp, special, pk);
    env.errs.clear();
    if (poison) begin
      longint a = (l.ext_in + $urandom_range(l.in_h - 1) * l.in_row_pitch +
                   $urandom_range(l.in_w - 1) * l.in_pix_pitch) & ~longint'(7);
      env.errs.add_rd(a, a + 7, AXI_RESP_OKAY, 1);
      ri_log::info($sformatf("RPOISON on external input lane %010h", a));
    end
    read_bars(b0);
    submit();
    sample_feat(l, int'(sp), int'(pk));
    if (poison) begin
      cpl_rec_t r;
      if (!model_rec(l.tag, r)) ri_log::error("ext poison: no record of the layer");
      else if (r.status != CPL_POISONED || r.err_class != ERR_RPOISON)
        ri_log::error($sformatf("ext poison: the model expects status %0d class %0d",
                                r.status, r.err_class));
      else ri_log::info($sformatf("ext poison: %0d poisoned output lanes expected",
                                  r.poison_count));
    end else if (self_check) check_model(l, last_act);
    wait_done();
    read_bars(b1);
    bar_advance(b0, b1);
    env.cov.sample_band(l, bar_delta);
    ri_log::info($sformatf({"ext layer %0d: %0d bands, halo %0d, nz_macs %0d; barrier waits ",
                            "load %0d in %0d out %0d store %0d"}, i, l.n_bands(), l.halo(),
                           env.model.last_nz_macs, bar_delta[0], bar_delta[1], bar_delta[2],
                           bar_delta[3]));
    env.errs.clear();
  endtask

  virtual task body();
    read_ext_args();
    for (int i = 0; i < nlayers; i++) run_ext_layer(i);
  endtask
endclass
