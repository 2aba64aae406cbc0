// ri_test_rand: random regression against the reference model. One run executes a
// shuffled list of steps, each a batch of descriptors behind one doorbell run to its last
// record: resident compute layers (matrix multiply, 1x1, 3x3, strided, dilated, padded,
// depthwise, each pinned once, then drawn freely), pool commands, random 3-D DMA batches,
// band-streaming layers (optionally RPOISON on the external input), descriptor and fetch
// errors, read errors on loads, a weight-format error, a single-shot FIFO parity
// injection, a fatal parity error and reset under traffic (both recovered by reset), and
// the error steps of ri_test_rand_err: write bus errors, ERR_POLICY aborts, software
// abort, response watchdogs, HUNG (recovered by reset) and SECDED injection, and command
// overlap (two resident convolutions in flight, clean, with an uncorrectable word in
// either, aborts of either, a software abort of both). Layer steps alternate INT4
// weights (not on depthwise layers); band steps alternate plain, a band store's B error
// and a software abort. Rejected
// descriptors are also inserted at random into the layer, pool and DMA batches. Operand
// type, output format, activation, residual and sparsity of each compute layer, and each
// error step's variant, take the value used least so far. Expected memory, records,
// capture, counters and interrupts come from the model (the FIFO injection's record from
// its rendering of the errors chapter, ri_fifo_par); the scoreboard checks memory and
// records before each reset and at the end. At the end every kind, feature value,
// variant and piece of evidence the test names is printed with its count and must be
// non-zero. The FIFO step draws IDs 0..30 only: IDs 31..35 name storages the RTL does
// not have yet. Plusargs: +STEPS=<n> random steps after the fixed list (default 0), +SEED.
class ri_test_rand extends ri_test_rand_err;
  typedef enum int {
    K_LAYER = 0,
    K_POOL  = 1,
    K_DMA   = 2,
    K_BAND  = 3,
    K_DESC  = 4,
    K_RDERR = 5,
    K_FMT   = 6,
    K_FIFO  = 7,
    K_RESET = 8,
    K_FATAL = 9,
    K_WRERR = 10,
    K_POL   = 11,
    K_SWAB  = 12,
    K_WDOG  = 13,
    K_HUNG  = 14,
    K_ECC   = 15,
    K_OVL   = 16,
    K_NUM   = 17
  } kind_e;

  // band-streaming step variants: plain (RPOISON on the input in one of three), a band
  // store's B error, a software abort
  typedef enum int {
    BV_PLAIN = 0,
    BV_WRERR = 1,
    BV_SWAB  = 2,
    BV_NUM   = 3
  } band_e;

  // command-overlap step variants (two resident 1x1 convolutions, the later with
  // wait_prev = 0): clean; an uncorrectable word in A's residual (poisons A); the same
  // with ERR_POLICY.SPM_UE (A aborts with B started, B runs again); an uncorrectable word
  // in B's first input word with ERR_POLICY.SPM_UE (B's abort waits for A's record); a
  // software abort with both in flight
  typedef enum int {
    OV_CLEAN   = 0,
    OV_A_POIS  = 1,
    OV_A_ABORT = 2,
    OV_B_ABORT = 3,
    OV_SW      = 4,
    OV_NUM     = 5
  } ovl_e;

  // Parity storages exist in the RTL below this ID: the IDs FIFO_IDS names above it (31 ..
  // 35: DMA client request FIFOs, completion B buffer, watchdog issue-time FIFOs, the
  // decoder's cursor valid bits and epoch) have no parity storage yet, so the FIFO step
  // does not draw them
  localparam int FIFO_IDS_BUILT = 31;

  // compute layer shapes pinned once each (FL_ANY: nothing pinned)
  typedef enum int {
    FL_MATMUL = 0,
    FL_1X1    = 1,
    FL_3X3    = 2,
    FL_STRIDE = 3,
    FL_DIL    = 4,
    FL_PAD    = 5,
    FL_DW     = 6,
    FL_NUM    = 7,
    FL_ANY    = 8
  } flav_e;

  ri_gen_layer g;
  ri_gen_dma gd;
  int steps_extra = 0;
  kind_e plan[$];
  flav_e plan_fl[$];
  // stimulus tallies (queued commands)
  int n_kind[];
  int n_flav[];
  int n_dtype[];
  int n_out[];
  int n_act[];
  int n_res[];
  int n_sp[];
  int n_pool[];  // by pool mode
  int n_poolk[];  // by entry of the pool step's table
  int n_desc_ins;  // rejected descriptors inserted into other batches
  // evidence from the written records and the bus (more in ri_test_rand_err)
  int ev_fifo;  // records with a FIFO parity class, shot applied
  int ev_reset;  // resets asserted with AXI transactions outstanding
  int ev_reset_cmd;  // commands lost to a reset (not completed when it came)
  int ev_fetch;  // descriptors rejected for a fetch error (tag 0)
  int ev_fatal;  // fatal parity errors (STATUS.FATAL, o_irq_fatal)
  int ev_bands;  // band-streaming records with more than one band
  int ev_wpois;  // write bursts with WPOISON
  bit fmt_on;  // corrupt() applies the count error
  int n_bv[];  // band step variants drawn
  int n_ov[];  // overlap step variants drawn
  int n_w4[];  // layer steps without / with INT4 weights
  int ev_int4;  // INT4 layer records written, not rejected
  int ev_band_wr;  // band-streaming records ABORTED WR_BUS
  int ev_band_swab;  // band-streaming records ABORTED SW_ABORT
  int ev_ov[];  // per overlap variant: both commands seen in flight, records as drawn
  longint t_front;  // first cycle the watched tag is the executing command (-1 none)
  bit watching;

  function new(ri_env e, string n);
    super.new(e, n);
    g          = new();
    gd         = new();
    n_kind     = new[K_NUM];
    n_flav     = new[FL_NUM];
    n_dtype    = new[2];
    n_out      = new[2];
    n_act      = new[4];
    n_res      = new[2];
    n_sp       = new[ri_gen_wmat::SP_NUM];
    n_pool     = new[3];
    n_poolk    = new[5];
    n_bv       = new[BV_NUM];
    n_ov       = new[OV_NUM];
    n_w4       = new[2];
    ev_ov      = new[OV_NUM];
    max_cycles = 6000000;
    void'($value$plusargs("STEPS=%d", steps_extra));
  endfunction

  // ---------------------------------------------------------------- small helpers
  function void limits_compute();
    g.max_hw   = (CFG.NUM_LANES < 16) ? 6 : 10;
    g.max_c    = (CFG.NUM_LANES < 16) ? 20 : 64;
    g.max_m    = (CFG.NUM_LANES < 16) ? 12 : 32;
    g.max_macs = (CFG.NUM_LANES < 16) ? 30000 : 200000;
  endfunction

  function void unpin();
    g.fix_mode   = -1;
    g.fix_k      = -1;
    g.fix_stride = -1;
    g.fix_dil    = -1;
    g.fix_pad    = -1;
    g.fix_act    = -1;
  endfunction

  // Pins the shape knobs of flavour f.
  function void pin(flav_e f);
    unpin();
    case (f)
      FL_MATMUL: g.fix_mode = MODE_MATMUL;
      FL_1X1: begin
        g.fix_mode = MODE_CONV;
        g.fix_k    = 1;
      end
      FL_3X3: begin
        g.fix_mode   = MODE_CONV;
        g.fix_k      = 3;
        g.fix_stride = 1;
        g.fix_dil    = 1;
        g.fix_pad    = 1;
      end
      FL_STRIDE: begin
        g.fix_mode   = MODE_CONV;
        g.fix_k      = $urandom_range(5, 2);
        g.fix_stride = 2;
      end
      FL_DIL: begin
        g.fix_mode = MODE_CONV;
        g.fix_k    = 3;
        g.fix_dil  = $urandom_range(3, 2);
        g.fix_pad  = g.fix_dil;
      end
      FL_PAD: begin
        g.fix_mode = MODE_CONV;
        g.fix_k    = $urandom_range(7, 3);
        g.fix_pad  = $urandom_range(3, 1);
      end
      FL_DW:     g.fix_mode = MODE_DEPTHWISE;
      default:   ;
    endcase
  endfunction

  // Shape flavours a layer has (several at once: a padded strided 3x3 convolution).
  function void tally_flav(ri_layer l);
    int pad = (l.pad_top > l.pad_left) ? l.pad_top : l.pad_left;
    if (l.mode == MODE_MATMUL) n_flav[FL_MATMUL]++;
    if (l.mode == MODE_CONV && l.kh == 1 && l.kw == 1) n_flav[FL_1X1]++;
    if (l.mode != MODE_MATMUL && l.kh == 3 && l.kw == 3) n_flav[FL_3X3]++;
    if (l.stride == 2) n_flav[FL_STRIDE]++;
    if (l.dil > 1 && (l.kh > 1 || l.kw > 1)) n_flav[FL_DIL]++;
    if (pad > 0) n_flav[FL_PAD]++;
    if (l.mode == MODE_DEPTHWISE) n_flav[FL_DW]++;
  endfunction

  // Operand type, output format, residual and activation of the next compute layer: the
  // least-used value of each.
  function void pick_feat(bit allow_pwl = 1);
    g.dtype    = least(n_dtype, 2);
    g.out_fmt  = least(n_out, 2);
    g.residual = least(n_res, 2);
    g.fix_act  = least(n_act, allow_pwl ? 4 : 3);
  endfunction

  function void tally_feat(ri_layer l, ri_gen_wmat::sparsity_e sp);
    n_dtype[l.dtype]++;
    n_out[l.out_fmt]++;
    n_res[l.residual_en]++;
    n_act[l.act]++;
    n_sp[sp]++;
    tally_flav(l);
  endfunction

  // Draws a compute layer of flavour f (redrawn while a pinned flavour is missed, for
  // example a stride-2 layer with a single output pixel).
  function void draw_layer(flav_e f, output ri_layer l);
    for (int t = 0; t < 30; t++) begin
      void'(g.draw(l));
      case (f)
        FL_STRIDE: if (l.out_h > 1 || l.out_w > 1) break;
        FL_PAD:    if (l.pad_top > 0) break;
        default:   break;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- rejected descriptors
  // A descriptor the descriptor check rejects: an unknown opcode, a DMA whose
  // scratchpad extent passes the end of the scratchpad, or a pool command with ext_io.
  function bit [DESC_BITS-1:0] bad_desc();
    bit [DESC_BITS-1:0] d = '0;
    case ($urandom_range(
        2
    ))
      0: begin
        d[7:0]   = 8'($urandom_range(255, 4));
        d[31:16] = 16'(tag_next++);
      end
      1: begin
        ri_dma_op op = new();
        op.dir       = $urandom_range(1);
        op.ext_addr  = ext_alloc(4096);
        op.spm_addr  = CFG.SPM_BYTES - 8 * $urandom_range(8, 1);
        op.row_bytes = $urandom_range(512, 65);
        op.tag       = tag_next++;
        d            = op.to_bits();
      end
      default: begin
        ri_layer p = g.make_pool(POOL_MAX, 2, 2, 0, DT_INT8, 4);
        p.in_base    = 0;
        p.out_base   = 0;
        p.param_base = 0;
        p.ext_io     = 1;
        p.tag        = tag_next++;
        d            = p.to_bits();
      end
    endcase
    return d;
  endfunction

  // Inserts a rejected descriptor at a random place of the pending batch.
  function void insert_bad();
    // never last: the last descriptor of a batch gets irq_en
    int pos = (pending.size() > 0) ? $urandom_range(pending.size() - 1) : 0;
    pending.insert(pos, bad_desc());
    pending_irq.insert(pos, 1'b0);
    n_desc_ins++;
  endfunction

  // ---------------------------------------------------------------- steps
  // A resident compute layer of flavour f with the least-used features, optionally a
  // rejected descriptor inserted into its batch.
  task step_layer(flav_e f);
    ri_layer                  l;
    ri_gen_wmat::sparsity_e   sp = ri_gen_wmat::sparsity_e'(least(n_sp, ri_gen_wmat::SP_NUM));
    ri_gen_params::pwl_kind_e pk;
    int                       k0;
    pk = ri_gen_params::pwl_kind_e'($urandom_range(ri_gen_params::PWL_NUM - 1));
    limits_compute();
    pin(f);
    pick_feat();
    // INT4 weights (W4A8 or W4A16 by the operand type) on the least-used side, not on
    // depthwise layers
    g.wt_int4 = !(f inside {FL_DW, FL_ANY}) && least(n_w4, 2) == 1;
    draw_layer(f, l);
    g.wt_int4 = 0;
    n_w4[l.wt_int4]++;
    spm_next = 0;
    l        = queue_feat(l, sp, (l.dtype == DT_BF16 && $urandom_range(2) == 0) ? 5 : 0, pk);
    if ($urandom_range(1) == 0) insert_bad();
    tally_feat(l, sp);
    sample_feat(l, int'(sp), int'(pk));
    k0 = env.model.exp_cpl.size();
    run_batch();
    if (l.wt_int4)
      for (int k = k0; k < env.model.exp_cpl.size(); k++) begin
        cpl_rec_t r;
        if (env.model.exp_cpl[k].rec.tag == 16'(l.tag) && written_rec(
                env.model.exp_cpl[k].cmd, r
            ) && r.status != CPL_ABORTED)
          ev_int4++;
      end
  endtask

  // A pool command (max 3x3/2 padded, max 2x2/2, average 3x3/2 padded, average 2x2/1
  // padded, global average), the least-used kind and operand type.
  task step_pool();
    int kinds[5][4] = '{
        '{POOL_MAX, 3, 2, 1},
        '{POOL_MAX, 2, 2, 0},
        '{POOL_AVG, 3, 2, 1},
        '{POOL_AVG, 2, 1, 1},
        '{POOL_GAVG, 1, 1, 0}
    };
    int i;
    int dt = least(n_dtype, 2);
    ri_layer l;
    begin
      // the least-used pool mode, then its least-used table entry
      int m = least(n_pool, 3);
      i = -1;
      foreach (kinds[j]) if (kinds[j][0] == m && (i < 0 || n_poolk[j] < n_poolk[i])) i = j;
    end
    unpin();
    g.max_hw = (CFG.NUM_LANES < 16) ? 7 : 11;
    g.max_c  = (CFG.NUM_LANES < 16) ? 12 : 40;
    l        = g.make_pool(kinds[i][0], kinds[i][1], kinds[i][2], kinds[i][3], dt);
    spm_next = 0;
    l        = queue_feat(l, ri_gen_wmat::SP_DENSE, (dt == DT_BF16) ? 5 : 0);
    if ($urandom_range(1) == 0) insert_bad();
    n_pool[l.mode]++;
    n_poolk[i]++;
    n_dtype[dt]++;
    sample_feat(l, -1);
    run_batch();
  endtask

  // Random 3-D DMA loads and stores at random alignment on a loaded scratchpad area;
  // the batch ends with a store.
  task step_dma();
    int           area_n = (CFG.SPM_BYTES >= 65536) ? 16384 : 8192;
    int           area;
    int           nops = $urandom_range(6, 3);
    byte unsigned init                                             [];
    spm_next = 0;
    area     = spm_alloc(area_n);
    init     = new[area_n];
    foreach (init[i]) init[i] = 8'($urandom);
    load_blob(area, init);
    for (int i = 0; i < nops; i++) begin
      ri_dma_op op = new();
      bit       dir = (i == nops - 1) ? 1'b1 : 1'($urandom_range(1));
      longint   ea;
      gd.max_row = (i % 3 == 0) ? 1200 : 200;
      do begin
        if (!gd.randomize()) ri_log::error("ri_gen_dma: randomize() failed");
      end while (gd.spm_extent() + 64 > area_n);
      ea = ext_alloc(gd.planes * (gd.rows * (gd.row_bytes + gd.ext_gap) + gd.ext_pgap) + 4096);
      if (dir == 0) begin
        byte unsigned src[];
        src = new[gd.planes * (gd.rows * (gd.row_bytes + gd.ext_gap) + gd.ext_pgap) + 4096];
        foreach (src[j]) src[j] = 8'($urandom);
        env.put_ext(ea, src);
        gd.ext_off = gd.ext_off % 64;
      end
      gd.apply(op, ea, area, dir);
      add_dma(op);
    end
    if ($urandom_range(1) == 0) insert_bad();
    run_batch();
  endtask

  // Descriptor errors between good commands: a load, one to three rejected descriptors, a
  // store whose descriptor cannot be read (SLVERR, DECERR or RPOISON on one beat of its
  // ring slot: rejected with tag 0), a store of the loaded region (the queue continues
  // past each rejection).
  task step_desc();
    int           a;
    int           n = 2048;
    byte unsigned b                             [];
    longint       da;
    int           k0 = env.model.exp_cpl.size();
    spm_next = 0;
    a        = spm_alloc(n);
    b        = new[n];
    foreach (b[i]) b[i] = 8'($urandom);
    load_blob(a, b);
    for (int i = $urandom_range(3, 1); i > 0; i--) add(bad_desc());
    da = ring_base + 64 * (next_idx() & ((1 << ring_log2) - 1)) + 8 * $urandom_range(7);
    env.errs.clear();
    case ($urandom_range(
        2
    ))
      0: env.errs.add_rd(da, da, AXI_RESP_SLVERR, 0);
      1: env.errs.add_rd(da, da, AXI_RESP_DECERR, 0);
      default: env.errs.add_rd(da, da + 7, AXI_RESP_OKAY, 1);
    endcase
    store_blob(a, n);
    store_blob(a, n);
    run_batch();
    env.errs.clear();
    env.sb.collect_records();
    for (int k = k0; k < env.model.exp_cpl.size(); k++) begin
      cpl_rec_t r;
      if (written_rec(
              env.model.exp_cpl[k].cmd, r
          ) && r.status == CPL_ABORTED && r.tag == 0 &&
              r.err_class inside {ERR_RD_BUS, ERR_RPOISON})
        ev_fetch++;
    end
  endtask

  // Read errors on loads under the default policy (poison and continue): SLVERR on a few
  // beats and RPOISON on one lane of a DMA area (stored back afterwards), and DECERR or
  // RPOISON on the activation load of a compute layer, whose outputs carry the poison to
  // the store.
  task step_rderr();
    int                     n = 2048;
    int                     area;
    longint                 e1;
    byte unsigned           src                                                             [];
    ri_dma_op               op = new();
    ri_layer                l;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'(least(n_sp, ri_gen_wmat::SP_NUM));
    longint                 ea;
    env.errs.clear();
    spm_next = 0;
    area     = spm_alloc(n);
    e1       = ext_alloc(n + 64);
    src      = new[n + 64];
    foreach (src[i]) src[i] = 8'($urandom);
    env.put_ext(e1, src);
    // SLVERR on a few beats of the first half's load, RPOISON on one lane of the second's
    ea = e1 + $urandom_range(n / 2 - 4 * WBY);
    env.errs.add_rd(ea, ea + $urandom_range(3 * WBY), AXI_RESP_SLVERR, 0);
    ea = (e1 + n / 2 + $urandom_range(n / 2 - 16)) & ~longint'(7);
    env.errs.add_rd(ea, ea + 7, AXI_RESP_OKAY, 1);
    op.ext_addr  = e1;
    op.spm_addr  = area;
    op.row_bytes = n / 2;
    add_dma(op);
    op           = new();
    op.ext_addr  = e1 + n / 2;
    op.spm_addr  = area + n / 2;
    op.row_bytes = n / 2;
    add_dma(op);
    store_blob(area, n);
    // the compute layer: INT8 or BF16, any shape
    limits_compute();
    unpin();
    pick_feat();
    void'(g.draw(l));
    l  = queue_feat(l, sp, 0, ri_gen_params::PWL_SIGMOID);
    ea = feat_in_ext + ($urandom_range(l.in_h * l.in_row_pitch - 1) & ~32'(7));
    if ($urandom_range(1)) env.errs.add_rd(ea, ea, AXI_RESP_DECERR, 0);
    else env.errs.add_rd(ea, ea + 7, AXI_RESP_OKAY, 1);
    tally_feat(l, sp);
    sample_feat(l, int'(sp), -1);
    run_batch();
    env.errs.clear();
  endtask

  // Weight-format error: one tile's stored count differs from its pattern's popcount; the
  // layer aborts with class FORMAT (the model gives block row, tile position, check and
  // header address); its outputs are not stored. A DMA batch after it must run clean.
  virtual function void corrupt(ri_layer l, ref byte unsigned img[], input int tiles);
    int ho;
    int t;
    int pat;
    int pc = 0;
    if (!fmt_on || tiles == 0) return;
    ho  = ri_bbcsr::hdr_off(l.br());
    t   = $urandom_range(tiles - 1);
    pat = {img[ho+4*t+1], img[ho+4*t]};
    for (int i = 0; i < 16; i++) pc += (pat >> i) & 1;
    pc            = (pc == 16) ? 15 : pc + 1;
    img[ho+4*t+2] = 8'(pc);
    img[ho+4*t+3] = 8'h00;
    ri_log::info($sformatf("format error: tile %0d of %0d, count set to %0d", t, tiles, pc));
  endfunction

  task step_fmt();
    ri_layer                l;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1));
    limits_compute();
    unpin();
    g.fix_mode = $urandom_range(1) ? MODE_CONV : MODE_MATMUL;
    g.dtype    = DT_INT8;
    g.out_fmt  = 0;
    g.residual = 0;
    void'(g.draw(l));
    spm_next = 0;
    fmt_on   = 1;
    l        = queue_layer_x(l, sp, 0);
    fmt_on   = 0;
    run_batch();
  endtask

  // Single-shot parity injection (errors chapter, Internal FIFO parity) into a storage
  // chosen at random among those a {compute, store, load} batch writes and that do not
  // stop the block; ERR_POLICY.FIFO_DATA set, so a data-field error aborts the writer.
  // Expected record of the writer, first-error capture and the shot applied come from
  // ri_fifo_par; the other records from the model.
  task step_fifo();
    ri_layer                           l;
    bit                [DESC_BITS-1:0] cmp;
    int                                ra;
    int                                rb;
    int                                nb = (WBY == 32) ? 2048 : 512;
    int                                id;
    bit                                ctrl;
    ri_fifo_par::out_s                 o;
    int                                idx;
    int                                wk;
    int                                est;
    int                                ecls;
    int                                k0;
    longint                            da;
    bit                [         31:0] v;
    ri_layer                           c = new();
    string                             what;
    // the operands: conv1x1 with residual and the activation table
    l             = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    l.residual_en = 1;
    l.act         = ACT_PWL;
    spm_next      = 0;
    l             = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    cmp           = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    run_batch();
    set_policy(1 << POL_FIFO_DATA);
    do begin
      id   = $urandom_range(FIFO_IDS_BUILT - 1);
      ctrl = $urandom_range(1);
      o    = ri_fifo_par::outcome(id, ctrl, policy);
    end while (o.outcome == ri_fifo_par::O_FATAL || o.outcome == ri_fifo_par::O_NONE ||
             o.needs_int4);
    what = $sformatf(
        "FIFO %0d field %0d (%s %s)",
        id,
        o.field,
        ri_fifo_par::wname(
            o.writer
        ),
        ri_fifo_par::oname(
            o.outcome
        )
    );
    c.from_bits(cmp);
    c.tag = tag_next++;
    clear_first();
    env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
    arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << INJ_FIFO_CTRL_BIT));
    idx = next_idx();
    da  = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
    add(c.to_bits());
    void'(store_from(ra, nb));
    void'(load_to(rb, nb));
    k0 = env.model.exp_cpl.size();
    submit();
    ri_log::info({what, ": injected"});
    case (o.writer)
      ri_fifo_par::W_STORE: wk = 1;
      ri_fifo_par::W_LOAD:  wk = 2;
      default:              wk = 0;
    endcase
    ri_fifo_par::expect_rec(o, est, ecls);
    if (o.outcome == ri_fifo_par::O_REJECT) begin
      int          k = rec_k(idx);
      ri_exp_cpl_s x = env.model.exp_cpl[k];
      x.rec.tag        = 0;
      x.rec.nz_macs_hi = 0;
      x.rec.nz_macs_lo = 0;
      if (x.irq_en) env.model.n_irq_done--;
      x.irq_en             = 0;
      env.model.exp_cpl[k] = x;
      set_rec(k, CPL_ABORTED, ERR_RPOISON, 1, 0, da, 0);
    end else begin
      int k = rec_k(idx + wk);
      set_rec(k, est, ecls, o.info_mask != 0, o.info, 0);
      if (o.writer == ri_fifo_par::W_STORE) outputs_maybe(env.model.exp_cpl[k].cmd);
      if (o.writer == ri_fifo_par::W_LOAD) spm_undef(rb, nb);
    end
    wait_done();
    tally_step(k0);
    rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM]) ri_log::error($sformatf("%s: INJ_CTRL %08h still armed", what, v));
    env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
    if (o.outcome == ri_fifo_par::O_REJECT)
      check_rec(what, idx, CPL_ABORTED, ERR_RPOISON, 1, da, 32'hFFFF_FFFF, 0);
    else check_rec(what, idx + wk, est, ecls, 1, 0, o.info_mask, o.info);
    check_first(what, o.cls, o.src, 1, 0, o.info_mask, o.info);
    begin
      cpl_rec_t r;
      int       k = rec_k(idx + ((o.outcome == ri_fifo_par::O_REJECT) ? 0 : wk));
      if (!v[INJ_ARM] && written_rec(
              env.model.exp_cpl[k].cmd, r
          ) && int'(r.err_class) == ((o.outcome == ri_fifo_par::O_REJECT) ? ERR_RPOISON : o.cls))
        ev_fifo++;
    end
    // the compute's outputs are not stored; an aborted compute leaves them undefined
    spm_undef(l.out_base, l.out_h * l.out_row_pitch);
    set_policy(0);
    clear_first();
  endtask

  // Reset under traffic: everything so far is judged first; then a layer batch starts and
  // the core and APB resets are asserted while its transactions are outstanding (at a
  // random cycle after the first one). Every command in flight is lost; the rings are
  // programmed again from index 0 and the following steps must run as the model predicts.
  task step_reset();
    ri_layer l;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1));
    int delay;
    int nout;
    bit [31:0] v;
    longint c0;
    env.sb.check_all();
    limits_compute();
    unpin();
    g.dtype    = $urandom_range(1);
    g.out_fmt  = $urandom_range(1);
    g.residual = $urandom_range(1);
    g.fix_act  = -1;
    void'(g.draw(l));
    spm_next = 0;
    l        = queue_feat(l, sp);
    submit();
    // after a random number of bursts, the first cycle with a transaction outstanding
    delay = $urandom_range(12, 1);
    nout  = env.axi.n_rd + env.axi.n_wr;
    c0    = env.cycle();
    while ((env.axi.n_rd + env.axi.n_wr - nout < delay || env.mon.outstanding() == 0) &&
           env.cycle() - c0 < 100000)
      @(posedge env.axi_vif.clk);
    nout = env.mon.outstanding();
    env.apb.rd(REG_RING_CONS, v);
    ri_log::info($sformatf(
                 {
                   "reset %0d cycles after the doorbell: %0d AXI transactions ",
                   "outstanding, %0d of %0d commands done"
                 },
                 env.cycle() - t_doorbell,
                 nout,
                 v[15:0],
                 prod
                 ));
    if (nout > 0) ev_reset++;
    ev_reset_cmd += (prod - int'(v[15:0])) & 16'hFFFF;
    do_reset();
  endtask

  // Fatal parity error and recovery by reset: a single shot into a control field the
  // errors chapter makes fatal (descriptor fetch buffer ID 23, B tracker ID 27, W-order
  // FIFO ID 28) with a {compute, store, load} batch queued. The block must stop issuing
  // (STATUS.FATAL, IRQ_STATUS.FATAL, o_irq_fatal) with RING_CONS at the first record not
  // written and no record from it on; everything else is judged, then the block is reset
  // and the following steps must run as the model predicts.
  task step_fatal();
    ri_layer                           l;
    bit                [DESC_BITS-1:0] cmp;
    int                                ra;
    int                                rb;
    int                                nb = (WBY == 32) ? 2048 : 512;
    int                                ids                           [3] = '{23, 27, 28};
    int                                id;
    bit                                ctrl;
    ri_fifo_par::out_s                 o;
    int                                idx;
    int                                fidx;
    bit                [         31:0] v;
    ri_layer                           c = new();
    string                             what;
    l        = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    spm_next = 0;
    l        = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    cmp      = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    run_batch();
    set_policy(1 << POL_FIFO_DATA);
    id   = ids[$urandom_range(2)];
    ctrl = (id == 23) ? 1'b1 : 1'($urandom_range(1));
    o    = ri_fifo_par::outcome(id, ctrl, policy);
    if (o.outcome != ri_fifo_par::O_FATAL)
      ri_log::error($sformatf("FIFO %0d: the errors chapter's outcome is not fatal", id));
    what = $sformatf("fatal FIFO %0d field %0d (%s)", id, o.field, ri_fifo_par::wname(o.writer));
    c.from_bits(cmp);
    c.tag = tag_next++;
    clear_first();
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
    arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << INJ_FIFO_CTRL_BIT));
    idx = next_idx();
    add(c.to_bits());
    void'(store_from(ra, nb));
    void'(load_to(rb, nb));
    submit();
    ri_log::info({what, ": injected"});
    // the fetch (23) and the first AXI write (28, the compute's record) stop the block
    // before the compute's record; the B tracker (27) stops it at the store
    fidx = idx + ((o.writer == ri_fifo_par::W_STORE) ? 1 : 0);
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (!v[2]) ri_log::error($sformatf("%s: STATUS %08h, FATAL never set", what, v));
    rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_FATAL]) ri_log::error($sformatf("%s: IRQ_STATUS %08h without FATAL", what, v));
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error({what, ": o_irq_fatal not high"});
    else if (v[IRQ_FATAL]) ev_fatal++;
    repeat (2000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(fidx))
      ri_log::error($sformatf(
                    "%s: RING_CONS %0d after the fatal error, expected %0d", what, v[15:0], fidx));
    no_records_from(fidx);
    spm_undef(rb, nb);
    env.sb.expect_fatal = 1;
    check_applied(what);
    check_first(what, o.cls, o.src, 1, 0, o.info_mask, o.info);
    // the records before the stop and every byte written so far, then the recovery
    env.sb.check_all();
    do_reset();
  endtask

  // ---------------------------------------------------------------- band streaming
  // Exact scratchpad regions (multiples of 256 bytes) in rows of 256 bytes.
  function void load_exact(int spm_addr, byte unsigned data[]);
    ri_dma_op op = new();
    longint   ea = ext_alloc(data.size());
    env.put_ext(ea, data);
    op.dir            = 0;
    op.ext_addr       = ea;
    op.spm_addr       = spm_addr;
    op.row_bytes      = 256;
    op.rows           = data.size() / 256;
    op.ext_row_stride = 256;
    op.spm_row_stride = 256;
    add_dma(op);
  endfunction

  function void store_exact(int spm_addr, int n);
    ri_dma_op op = new();
    op.dir            = 1;
    op.ext_addr       = ext_alloc(n);
    op.spm_addr       = spm_addr;
    op.row_bytes      = 256;
    op.rows           = n / 256;
    op.ext_row_stride = 256;
    op.spm_row_stride = 256;
    add_dma(op);
  endfunction

  // A band-streaming layer (as ri_test_ext places it): both buffer pairs loaded with
  // random bytes, weights, parameters (and table) and residual resident, the input
  // tensor in external memory at any alignment, the command, stores of both buffer pairs.
  function ri_layer queue_band(ri_layer l, ri_gen_wmat::sparsity_e sp,
                               ri_gen_params::pwl_kind_e pk);
    ri_wmat       w;
    byte unsigned act                               [];
    byte unsigned img                               [];
    byte unsigned par                               [];
    byte unsigned tbl                               [];
    byte unsigned res                               [];
    byte unsigned ibi                               [];
    byte unsigned obi                               [];
    byte unsigned guard                             [];
    int           tiles = 0;
    int           vbytes = 0;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    bit           dw = l.mode == MODE_DEPTHWISE;
    bit           bufs_first = $urandom_range(1);
    real          mag = feat_mag(l) / feat_gain;
    int           guard_a;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, dw, sp, l.dtype, 0);
    if (l.dtype == DT_INT8 && l.out_fmt == 0) ri_gen_params::gen(l.out_c, l.kdim(), par);
    else ri_gen_params::gen_fp(l.out_c, l.dtype, l.out_fmt, mag, par);
    if (l.residual_en && l.out_fmt == 0) ri_gen_params::gen_residual(par, l.out_c);
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    if (l.dtype == DT_BF16) fill_bf16(act, 0);
    // padding channels meet zero weights: finite normal values (0 * inf would be NaN)
    if (l.dtype == DT_BF16)
      for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
      for (int c = l.in_c; c < l.cp(); c++) begin
        int        a = y * l.in_row_pitch + x * l.in_pix_pitch + 2 * c;
        bit [15:0] v = ri_gen_wmat::bf_normal();
        act[a]   = v[7:0];
        act[a+1] = v[15:8];
      end
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes, dw ? l.cp() : 0);
    spm_next = 0;
    if (bufs_first) g.place_bufs(l, spm_next);
    l.wt_base    = spm_alloc(img.size());
    l.param_base = spm_alloc(par.size() + ((l.act == ACT_PWL) ? 512 : 0));
    if (l.residual_en) l.res_base = spm_alloc(out_n);
    if (!bufs_first) g.place_bufs(l, spm_next);
    guard_a  = spm_alloc(4 * WBY);
    l.ext_in = ext_alloc(act_n + 256) + g.ext_in_off;
    env.put_ext(l.ext_in, act);
    feat_in_ext    = l.ext_in;
    l.ext_out      = ext_alloc(out_n + 256) + g.ext_out_off;
    l.wt_tiles     = tiles;
    l.wt_val_bytes = vbytes;
    l.tag          = tag_next++;
    ibi            = new[512 * l.in_buf_size];
    foreach (ibi[i]) ibi[i] = 8'($urandom);
    obi = new[512 * l.out_buf_size];
    foreach (obi[i]) obi[i] = 8'($urandom);
    if (l.out_fmt) fill_bf16(obi, 0);
    load_exact(int'(l.ib(0)), ibi);
    load_exact(int'(l.ob(0)), obi);
    load_blob(l.wt_base, img);
    if (l.act == ACT_PWL) begin
      ri_gen_params::gen_pwl(pk, l.out_fmt, tbl);
      par = {par, tbl};
    end
    load_blob(l.param_base, par);
    if (l.residual_en) begin
      res = new[out_n];
      foreach (res[i]) res[i] = 8'($urandom);
      if (l.out_fmt) fill_bf16(res, 0);
      load_blob(l.res_base, res);
    end
    guard = new[4 * WBY];
    load_blob(guard_a, guard);
    add(l.to_bits());
    store_exact(int'(l.ib(0)), 512 * l.in_buf_size);
    store_exact(int'(l.ob(0)), 512 * l.out_buf_size);
    ri_log::info($sformatf("band-streaming layer %s sparsity %s", l.sprint(), ri_gen_wmat::name(sp)
                 ));
    return l;
  endfunction

  // Bursts of a transfer of nbytes from external e0 (at most 16 beats, never across 4 KiB).
  static function int n_bursts(longint unsigned e0, longint nbytes);
    longint unsigned a = e0 & ~longint'(WBY - 1);
    longint beats = ((e0 % WBY) + nbytes + WBY - 1) / WBY;
    int n = 0;
    while (beats > 0) begin
      longint k = (beats < 16) ? beats : 16;
      longint to4k = (4096 - (a % 4096)) / WBY;
      if (to4k < k) k = to4k;
      a += k * WBY;
      beats -= k;
      n++;
    end
    return n;
  endfunction

  // A band-streaming layer of at least two bands, the least-used features and the
  // least-used variant: plain (RPOISON on one lane of the external input tensor in one
  // of three), SLVERR or DECERR on the B of one of the first three bursts of its band
  // stores (ABORTED, WR_BUS), or CTRL.SW_ABORT while it executes (ABORTED, SW_ABORT; the
  // model is told, sw_abort). An aborted command leaves its buffers undefined, so the
  // buffer stores are left out of that batch.
  task step_band();
    ri_layer                  l;
    ri_gen_wmat::sparsity_e   sp = ri_gen_wmat::sparsity_e'(least(n_sp, ri_gen_wmat::SP_NUM));
    ri_gen_params::pwl_kind_e pk;
    int                       k0;
    int                       idx;
    band_e                    bv = band_e'(least(n_bv, BV_NUM));
    n_bv[bv]++;
    pk = ri_gen_params::pwl_kind_e'($urandom_range(ri_gen_params::PWL_NUM - 1));
    limits_compute();
    unpin();
    pick_feat();
    g.band_kind     = -1;
    g.fix_band_rows = -1;
    g.min_bands     = 2;
    for (int t = 0; t < 50; t++) begin
      void'(g.draw(l));
      if (l.out_h >= 3) break;
    end
    g.make_band(l);
    l = queue_band(l, sp, pk);
    idx = next_idx() - 3;  // the command, then the two buffer stores
    clear_faults();
    if (bv != BV_PLAIN)
      repeat (2) begin
        void'(pending.pop_back());
        void'(pending_irq.pop_back());
      end
    if (bv == BV_WRERR) begin
      int       nb = 0;
      bit [1:0] resp = $urandom_range(1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      int       nth;
      for (int y = 0; y < l.out_h; y++)
        nb += n_bursts(l.ext_out + longint'(y) * l.out_row_pitch, l.out_w * l.out_pix_pitch);
      nth = $urandom_range((nb < 3) ? nb - 1 : 2);
      void'(env.errs.add_wr_rule(AXI_ID_STORE, l.ext_out & ~longint'(WBY - 1),
                                 l.ext_out + l.out_h * l.out_row_pitch - 1, nth, resp, 0));
      ri_log::info($sformatf("band store B %s on burst %0d of %0d", resp == AXI_RESP_DECERR ?
                             "DECERR" : "SLVERR", nth, nb));
    end
    if (bv == BV_SWAB) env.model.sw_abort(idx);
    if (bv == BV_PLAIN && $urandom_range(2) == 0) begin
      longint a = (l.ext_in + $urandom_range(
          l.in_h - 1
      ) * l.in_row_pitch + $urandom_range(
          l.in_w - 1
      ) * l.in_pix_pitch) & ~longint'(7);
      env.errs.add_rd(a, a + 7, AXI_RESP_OKAY, 1);
      ri_log::info($sformatf("RPOISON on external input lane %010h", a));
    end
    tally_feat(l, sp);
    sample_feat(l, int'(sp), int'(pk));
    k0 = env.model.exp_cpl.size();
    if (bv != BV_PLAIN) err_begin();
    submit();
    if (bv == BV_SWAB) abort_at(l.tag, "abort during band streaming");
    wait_done();
    tally_step(k0);
    if (bv != BV_PLAIN) err_end((bv == BV_SWAB) ? "band abort" : "band store B error");
    begin
      cpl_rec_t r;
      for (int k = k0; k < env.model.exp_cpl.size(); k++)
      if (env.model.exp_cpl[k].rec.tag == l.tag && written_rec(env.model.exp_cpl[k].cmd, r)) begin
        if (r.status != CPL_ABORTED && l.n_bands() > 1) ev_bands++;
        if (r.status == CPL_ABORTED && r.err_class == ERR_WR_BUS) ev_band_wr++;
        if (r.status == CPL_ABORTED && r.err_class == ERR_SW_ABORT) ev_band_swab++;
      end
    end
    clear_faults();
  endtask

  // ---------------------------------------------------------------- command overlap
  task watch_front(int tag);
    t_front = -1;
    while (watching) begin
      @(posedge env.axi_vif.clk);
      if (t_front < 0 && env.irq_vif.p_cur_tag === 16'(tag)) t_front = env.cycle();
    end
  endtask

  // Command overlap (compute dataflow chapter, Command overlap; errors chapter, Two
  // commands in flight): two independent resident INT8 1x1 convolutions A (with an INT8
  // residual, so its post-processor drains for hundreds of cycles) and B (wait_prev = 0)
  // submitted together, in the least-used variant (ovl_e). The uncorrectable words are
  // planted by the scratchpad injection; the model follows them into A's residual read
  // and B's window fill, and is told of a software abort with both in flight
  // (sw_abort_two); records, capture, IRQ_STATUS and outputs against the model. Outputs
  // of an aborted command are not stored. The variant counts only when the probe shows
  // B executing before A's record was handed over (and the abort pulse before it).
  task step_ovl();
    ovl_e                   v = ovl_e'(least(n_ov, OV_NUM));
    ri_layer                la = (WBY == 32) ? conv1x1(8, 8, 64, 64) : conv1x1(4, 8, 16, 64);
    ri_layer                lb = (WBY == 32) ? conv1x1(8, 8, 64, 64) : conv1x1(4, 8, 16, 64);
    bit     [DESC_BITS-1:0] da;
    bit     [DESC_BITS-1:0] db;
    int                     ia;
    int                     ib;
    int                     k0;
    longint                 t0;
    longint                 t_ra;
    longint                 t_sw = -1;
    bit                     ok;
    string                  what = $sformatf("overlap variant %0d", v);
    n_ov[v]++;
    clear_faults();
    spm_next       = 0;
    la.residual_en = 1;
    la             = queue_feat(la, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    da             = pending.pop_back();
    void'(pending_irq.pop_back());
    lb.wait_prev = 0;
    lb           = queue_feat(lb, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    db           = pending.pop_back();
    void'(pending_irq.pop_back());
    run_batch();
    // A's residual tensor's last word (read by A's post-processor on its last pixel
    // group, after B has started), or B's first input word
    if (v == OV_A_POIS || v == OV_A_ABORT)
      plant((la.res_base + la.out_h * la.out_row_pitch - 1) / WBY * WBY, 73'h3);
    if (v == OV_B_ABORT) plant(lb.in_base / WBY * WBY, 73'h3);
    if (v == OV_A_ABORT || v == OV_B_ABORT) set_policy(1 << POL_SPM_UE);
    err_begin();
    ia = next_idx();
    add(da);
    ib = next_idx();
    add(db);
    if (v != OV_A_ABORT && v != OV_SW) store_blob(la.out_base, la.out_h * la.out_row_pitch);
    if (v != OV_B_ABORT && v != OV_SW) store_blob(lb.out_base, lb.out_h * lb.out_row_pitch);
    if (v == OV_SW) env.model.sw_abort_two(ia, ib);
    k0       = env.model.exp_cpl.size();
    t0       = env.cycle();
    watching = 1;
    fork
      watch_front(lb.tag);
    join_none
    submit();
    if (v == OV_SW) begin
      wait_exec(lb.tag);
      env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    end
    wait_done();
    watching = 0;
    tally_step(k0);
    t_ra = env.prb.rec_time(la.tag, t0);
    foreach (env.prb.sw_abort_t[i])
      if (t_sw < 0 && env.prb.sw_abort_t[i] >= t0) t_sw = env.prb.sw_abort_t[i];
    // A's reports that came with B dispatched carry B's tag in the capture (ERR_FIRST2:
    // the last dispatched command; the probe gives the cycles)
    if (v == OV_SW && t_front >= 0 && t_sw >= t_front) env.model.reps_tag(ia, lb.tag);
    if (v == OV_A_POIS || v == OV_A_ABORT) begin
      ri_probe_mon::err_s h[$];
      env.prb.find_errs(ERR_SPM_UE, t0, h);
      if (h.size() != 0 && t_front >= 0 && h[0].t >= t_front) env.model.reps_tag(ia, lb.tag);
    end
    err_end(what);
    ri_log::info($sformatf("%s: B front at %0d, A's record at %0d, abort pulse at %0d", what,
                           t_front, t_ra, t_sw));
    ok = t_front >= 0 && t_ra > t_front && (v != OV_SW || (t_sw >= 0 && t_sw < t_ra));
    if (v == OV_SW && !ok)
      ri_log::error({what, ": the software abort did not meet both commands in flight"});
    case (v)
      OV_A_POIS:  ok &= rec_is(ia, CPL_POISONED, ERR_SPM_UE) && rec_is(ib, CPL_OK, 0);
      OV_A_ABORT: ok &= rec_is(ia, CPL_ABORTED, ERR_SPM_UE) && rec_is(ib, CPL_OK, 0);
      OV_B_ABORT: ok &= rec_is(ia, CPL_OK, 0) && rec_is(ib, CPL_ABORTED, ERR_SPM_UE);
      OV_SW:      ok &= rec_is(ia, CPL_ABORTED, ERR_SW_ABORT) && rec_is(ib, CPL_ABORTED, ERR_SW_ABORT);
      default:    ok &= rec_is(ia, CPL_OK, 0) && rec_is(ib, CPL_OK, 0);
    endcase
    if (ok) ev_ov[v]++;
    set_policy(0);
    // the planted word rewritten whole
    if (v == OV_A_POIS || v == OV_A_ABORT)
      void'(load_to((la.res_base + la.out_h * la.out_row_pitch - 1) / WBY * WBY, WBY));
    if (v == OV_B_ABORT) void'(load_to(lb.in_base / WBY * WBY, WBY));
    run_batch();
  endtask

  // ---------------------------------------------------------------- plan and body
  // Every kind once (every shape flavour once as a compute layer, pool three times, policy
  // aborts four times; DMA, band streaming, watchdogs and HUNG twice, so that each of
  // their variants occurs), then steps_extra random steps; shuffled.
  function void make_plan();
    kind_e ks[$];
    flav_e fs[$];
    for (int f = 0; f < FL_NUM; f++) begin
      ks.push_back(K_LAYER);
      fs.push_back(flav_e'(f));
    end
    for (int k = K_POOL; k < K_NUM; k++) begin
      int reps = (k == K_POOL || k == K_POL) ? ((k == K_POL) ? 4 : 3) :
          (k == K_BAND) ? BV_NUM : (k == K_OVL) ? OV_NUM :
          (k inside {K_DMA, K_WDOG, K_HUNG}) ? 2 : 1;
      for (int r = 0; r < reps; r++) begin
        ks.push_back(kind_e'(k));
        fs.push_back(FL_ANY);
      end
    end
    for (int i = 0; i < steps_extra; i++) begin
      kind_e k = kind_e'($urandom_range(K_NUM - 1));
      ks.push_back(k);
      fs.push_back(FL_ANY);
    end
    // Fisher-Yates on both lists together
    for (int i = ks.size() - 1; i > 0; i--) begin
      int    j = $urandom_range(i);
      kind_e tk = ks[i];
      flav_e tf = fs[i];
      ks[i] = ks[j];
      fs[i] = fs[j];
      ks[j] = tk;
      fs[j] = tf;
    end
    // a reset (or fatal error) neither first nor last: traffic before it, a check after
    for (int j = 1; j < ks.size() && is_rst(ks[0]); j++)
    if (!is_rst(ks[j])) begin
      kind_e tk = ks[0];
      flav_e tf = fs[0];
      ks[0] = ks[j];
      fs[0] = fs[j];
      ks[j] = tk;
      fs[j] = tf;
    end
    if (is_rst(ks[$])) begin
      ks.push_back(K_LAYER);
      fs.push_back(FL_ANY);
    end
    plan    = ks;
    plan_fl = fs;
  endfunction

  static function bit is_rst(kind_e k);
    return k == K_RESET || k == K_FATAL || k == K_HUNG;
  endfunction

  static function string kname(int k);
    case (k)
      K_LAYER: return "layer";
      K_POOL:  return "pool";
      K_DMA:   return "dma";
      K_BAND:  return "band";
      K_DESC:  return "desc_err";
      K_RDERR: return "rd_err";
      K_FMT:   return "format_err";
      K_FIFO:  return "fifo_parity";
      K_RESET: return "reset";
      K_FATAL: return "fatal_parity";
      K_WRERR: return "wr_err";
      K_POL:   return "policy_abort";
      K_SWAB:  return "sw_abort";
      K_WDOG:  return "watchdog";
      K_HUNG:  return "hung";
      K_ECC:   return "secded";
      K_OVL:   return "overlap";
      default: return "?";
    endcase
  endfunction

  // Prints a count and fails the test when it is zero.
  function void need(string what, int n);
    ri_log::info($sformatf("rand count %-28s %0d", what, n));
    if (n == 0) ri_log::error($sformatf("rand: %s never occurred in this run", what));
  endfunction

  function void report();
    string fl_n[FL_NUM] = '{
        "matmul",
        "conv 1x1",
        "conv 3x3",
        "strided",
        "dilated",
        "padded",
        "depthwise"
    };
    string act_n[4] = '{"act none", "act relu", "act clip", "act table"};
    foreach (n_kind[k]) need({"step ", kname(k)}, n_kind[k]);
    foreach (n_flav[f]) need({"layer ", fl_n[f]}, n_flav[f]);
    need("operands INT8", n_dtype[0]);
    need("operands BF16", n_dtype[1]);
    need("output INT8", n_out[0]);
    need("output BF16", n_out[1]);
    foreach (n_act[a]) need(act_n[a], n_act[a]);
    need("residual off", n_res[0]);
    need("residual on", n_res[1]);
    foreach (n_sp[s]) need({"sparsity ", ri_gen_wmat::name(ri_gen_wmat::sparsity_e'(s))}, n_sp[s]);
    need("pool max", n_pool[POOL_MAX]);
    need("pool average", n_pool[POOL_AVG]);
    need("pool global average", n_pool[POOL_GAVG]);
    need("records OK", ev_ok);
    need("records POISONED", ev_pois);
    need("records ABORTED", ev_abort);
    need("records DESC", ev_desc);
    need("records RD_BUS", ev_rd_bus);
    need("records RPOISON", ev_rpoison);
    need("records FORMAT", ev_format);
    need("FIFO parity records", ev_fifo);
    need("band layers of 2+ bands", ev_bands);
    need("resets under traffic", ev_reset);
    need("fatal parity errors", ev_fatal);
    need("descriptor fetch errors", ev_fetch);
    need("records OK after a reset", ev_after_rst);
    need("commands lost to reset", ev_reset_cmd);
    need("write bursts with WPOISON", ev_wpois);
    need("rejected descriptors inserted", n_desc_ins);
    need("records ABORTED WR_BUS", ev_sc[CPL_ABORTED][ERR_WR_BUS]);
    need("record B errors logged", ev_rec_b);
    need("policy aborts RD_BUS", ev_pol[PV_RD_BUS]);
    need("policy aborts RPOISON", ev_pol[PV_RPOISON]);
    need("policy aborts SPM_UE", ev_pol[PV_SPM_UE]);
    need("policy aborts ACC_UE", ev_pol[PV_ACC_UE]);
    need("poisoned, policy bit clear", ev_pol_cont);
    need("software aborts while busy", ev_swab);
    need("records ABORTED SW_ABORT", ev_sc[CPL_ABORTED][ERR_SW_ABORT]);
    need("software aborts while idle", ev_swab_idle);
    need("records ABORTED TIMEOUT", ev_sc[CPL_ABORTED][ERR_TIMEOUT]);
    need("TIMEOUT logged, no abort", ev_tmo_log);
    need("watchdog load held", n_wdog[WV_LOAD]);
    need("watchdog store B held", n_wdog[WV_STORE]);
    need("watchdog fetch held", n_wdog[WV_FETCH]);
    need("watchdog record B held", n_wdog[WV_CPL]);
    need("HUNG fatal errors", ev_hung);
    need("HUNG on a load", n_hung[0]);
    need("HUNG on a fetch", n_hung[1]);
    need("CE_SPM corrected words", ev_ce_spm);
    need("CE_ACC corrected words", ev_ce_acc);
    need("records POISONED SPM_UE", ev_sc[CPL_POISONED][ERR_SPM_UE]);
    need("records POISONED ACC_UE", ev_sc[CPL_POISONED][ERR_ACC_UE]);
    need("o_irq_ce rises", ev_irq_ce);
    need("layers with INT4 weights", n_w4[1]);
    need("INT4 layer records written", ev_int4);
    need("band store B errors (ABORTED WR_BUS)", ev_band_wr);
    need("band software aborts (SW_ABORT)", ev_band_swab);
    need("overlap, clean", ev_ov[OV_CLEAN]);
    need("overlap, A poisoned", ev_ov[OV_A_POIS]);
    need("overlap, A aborts with B started", ev_ov[OV_A_ABORT]);
    need("overlap, B aborts while A drains", ev_ov[OV_B_ABORT]);
    need("overlap, software abort of both", ev_ov[OV_SW]);
  endfunction

  // Write bursts with WPOISON since the last reset (from the bus monitor).
  function int wpois_bursts();
    int n = 0;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn t = env.mon.wr_log[i];
      bit           any = 0;
      if (t.epoch != env.sb.epoch) continue;
      foreach (t.pois[a]) if (t.pois[a]) any = 1;
      if (any) n++;
    end
    return n;
  endfunction

  virtual task body();
    make_plan();
    ri_log::info($sformatf("rand: %0d steps", plan.size()));
    foreach (plan[i]) begin
      ri_log::info($sformatf("rand step %0d: %s", i, kname(plan[i])));
      n_kind[plan[i]]++;
      if (is_rst(plan[i])) ev_wpois += wpois_bursts();
      case (plan[i])
        K_LAYER: step_layer(plan_fl[i]);
        K_POOL:  step_pool();
        K_DMA:   step_dma();
        K_BAND:  step_band();
        K_DESC:  step_desc();
        K_RDERR: step_rderr();
        K_FMT:   step_fmt();
        K_FIFO:  step_fifo();
        K_RESET: step_reset();
        K_FATAL: step_fatal();
        K_WRERR: step_wrerr();
        K_POL:   step_policy();
        K_SWAB:  step_swabort();
        K_WDOG:  step_wdog();
        K_HUNG:  step_hung();
        K_ECC:   step_secded();
        K_OVL:   step_ovl();
        default: ;
      endcase
    end
    ev_wpois += wpois_bursts();
    report();
  endtask
endclass
