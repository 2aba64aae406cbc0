// ri_test_int4_err: errors on the INT4 weight path against the reference model (errors
// chapter, Internal FIFO parity row 29 and Error injection; numerics chapter, INT4
// weights: poison; accumulator chapter, ECC, errors and injection (INT4)). Each case is
// a resident INT4 matrix multiply with its operands loaded by DMA; the model predicts the
// record, the bytes and their poison, the first-error capture and INJ_CTRL.ARM, and the
// test checks that the prediction is the case it provokes (status, class, capture class
// and source, how many outputs are poisoned) before the block is compared with it.
//   +PART=scale_ue  a scratchpad injection (data bit 0 and check bit 65 of the stored
//                   code word) armed before the scale table's load lands in its first
//                   sub-word, the record of block row 0, group 0; the decoder's first
//                   read of that word reports SPM_UE (source SPM, info[19:16] the
//                   metadata port) and returns the record poisoned, so the sums of block
//                   row 0 fold poisoned in every pixel group: POISONED, SPM_UE, the four
//                   channels of block row 0 poisoned, the others clean (W4A8, W4A16).
//   +PART=fifo29    INJ_FIFO on the scale-record queue (ID 29) armed while the block is
//                   idle: data field, the command's first record leaves the queue
//                   poisoned: POISONED, FIFO_DATA (source WSD), the sums of the first
//                   group-end segment (block row 0, first pixel group) poisoned (W4A8,
//                   W4A16); control field: the decoder halts, ABORTED, FIFO_CTRL.
//   +PART=fifo30    INJ_FIFO on the scheduler's scale-record buffer (ID 30, one field:
//                   field bit 0 with W4A8, 1 with W4A16) armed while the block is idle:
//                   the command's first record is taken poisoned: POISONED, FIFO_DATA
//                   (source BSCH), the sums of the first group-end segment (block row 0,
//                   first pixel group) poisoned and no others. One shot: the held corner
//                   of two failing records is a unit-bench test (bitmap scheduler chapter).
//   +PART=acc       an accumulator injection (two data bits of word 0) on an INT4 layer:
//                   (a) weights that make a partial write of block row 0 the first write
//                   of row 0 (one weight in channel 0 in the first K-slice of a group of
//                   several K-slices; the other block rows dense, so that entry is read
//                   again many groups later from the RAM), W4A8 and W4A16; (b) a fold the
//                   first write of row 0 (W4A16, channel 0's only weights in one quad of
//                   the group's last K-slice, no other weight in row 0 of any block row,
//                   one group, read by the drain): ACC_UE reported, POISONED, exactly one
//                   output poisoned (channel 0 of the first pixel).
// Every part runs in both configurations.
class ri_test_int4_err extends ri_test_int4;
  localparam int HK_ACC_P = 10;  // partial write first (see +PART=acc)
  localparam int HK_ACC_S = 11;  // fold first
  localparam int unsigned T_SPM = 1;
  localparam int unsigned T_ACC = 2;
  localparam int unsigned T_FIFO = 4;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    int ks4 = 4 * ri_int4_img::ks_cols(l);
    case (hook_kind)
      HK_ACC_P:
      for (int m = 0; m < w.m; m++)
        for (int k = 0; k < w.k; k++) begin
          bit on = legal(l, m, k);
          if (m < 4 && (k % l.gsize()) < ks4) on = (m == 0 && k % l.gsize() == 0) && on;
          w.set(m, k, on ? nz4() : 0);
        end
      HK_ACC_S:
      for (int m = 0; m < w.m; m++)
        for (int k = 0; k < w.k; k++) begin
          bit on = legal(l, m, k);
          if (m < 4) on = on && m == 0 && k >= l.gsize() - 4;
          else on = on && (m % 4) != 0;
          w.set(m, k, on ? nz4() : 0);
        end
      default: super.feat_hook(l, w, act);
    endcase
  endfunction

  // ---------------------------------------------------------------- registers
  task inj_arm(int unsigned target, bit [72:0] mask);
    env.apb.wr(REG_INJ_CTRL, 32'(target));
    env.apb.wr(REG_INJ_MASK_LO, mask[31:0]);
    env.apb.wr(REG_INJ_MASK_HI, mask[63:32]);
    env.apb.wr(REG_INJ_MASK_X, 32'(mask[72:64]));
    env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | target));
  endtask

  task clear_capture();
    env.model.elog.clear_capture();
    env.apb.wr(REG_ERR_CLEAR, 32'h1);
  endtask

  // The model must predict a first-error capture of class cls from source src; the
  // capture read back is compared with the model's.
  task check_capture(string what, int cls, int src);
    bit [31:0] f[4];
    int        valid;
    int        multi;
    ri_err_rep_s e;
    env.model.elog.capture(valid, e, multi);
    if (valid != 1 || e.cls != cls || e.src != src)
      ri_log::error($sformatf({"%s: the model predicts a capture valid %0d class %0d source ",
                               "%0d; the test provokes class %0d source %0d"}, what, valid,
                              e.cls, e.src, cls, src));
    env.apb.rd(REG_ERR_FIRST0, f[0]);
    env.apb.rd(REG_ERR_FIRST1, f[1]);
    env.apb.rd(REG_ERR_FIRST2, f[2]);
    env.apb.rd(REG_ERR_FIRST3, f[3]);
    ri_log::info($sformatf("%s: ERR_FIRST %08h %08h %08h %08h", what, f[0], f[1], f[2], f[3]));
    void'(env.model.elog.check(what, f[0], f[1], f[2], f[3]));
    if (f[0][0]) env.ecov.sample_err(int'(f[0][11:8]), int'(f[0][15:12]), 0, -1);
  endtask

  // INJ_CTRL.ARM against the model (cleared once the shot was applied).
  task check_arm(string what, bit armed);
    bit [31:0] v;
    env.apb.rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM] != armed)
      ri_log::error($sformatf("%s: INJ_CTRL %08h, model expects ARM %0d", what, v, armed));
  endtask

  // The model's record class of layer l must be cls.
  function void expect_class(ri_layer l, int cls, string what);
    cpl_rec_t r;
    if (!model_rec(l.tag, r)) return;
    if (int'(r.err_class) != cls)
      ri_log::error($sformatf("%s: the model predicts class %0d, the test provokes %0d", what,
                              r.err_class, cls));
  endfunction

  // Output elements of layer l that the model has poisoned (the scratchpad keeps poison
  // per 64-bit lane, so an element shares its lane's poison): n all of them, nin those of
  // channels lo .. hi of pixels below p_hi, nout those in a lane holding no such element.
  function void pois_out(ri_layer l, int lo, int hi, int p_hi, output int n, output int nin,
                         output int nout, output int all);
    bit tgt[longint];
    n = 0;
    nin = 0;
    nout = 0;
    all = 0;
    for (int p = 0; p < l.pixels() && p < p_hi; p++)
      for (int m = lo; m <= hi && m < l.out_c; m++) tgt[out_addr(l, p, m) >> 3] = 1;
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c; m++) begin
        longint a = out_addr(l, p, m);
        all++;
        if (!env.model.spm_pois[a]) continue;
        n++;
        if (m >= lo && m <= hi && p < p_hi) nin++;
        else if (!tgt.exists(a >> 3)) nout++;
      end
  endfunction

  function longint out_addr(ri_layer l, int p, int m);
    return l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) * l.out_pix_pitch +
        m * l.eout();
  endfunction

  // A matrix multiply with all Cp channels real (no padding channel) and K = ng groups.
  function ri_layer mk_mm(int gs, int ng, int out_c, bit dt);
    ri_layer l = mk(MODE_MATMUL, 1, gs * ng, out_c, gs, dt);
    l.in_c = l.cp();
    return l;
  endfunction

  // ---------------------------------------------------------------- parts
  task part_scale_ue();
    for (int ph = 0; ph < 2; ph++) begin
      ri_layer            l;
      bit                 dt = ph;
      int                 gs = 32 << $urandom_range(1);
      int                 k = -1;
      bit [DESC_BITS-1:0] rest[$];
      bit                 rest_irq[$];
      bit [72:0]          mask = 73'h1 | (73'h1 << 65);
      int                 n;
      int                 nin;
      int                 nout;
      int                 all;
      string              what = $sformatf("uncorrectable scale-table word W4A%0d G=%0d",
                                           dt ? 16 : 8, gs);
      l = mk_mm(gs, 2, (CFG.NUM_LANES < 16) ? 12 : 24, dt);
      env.errs.clear();
      clear_capture();
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      // the scale table's load goes after an injection armed while the block is idle
      foreach (pending[i]) begin
        ri_dma_op op = new();
        op.from_bits(pending[i]);
        if (pending[i][7:0] == OP_DMA && op.dir == 0 && op.ext_addr == feat_sc_ext && k < 0)
          k = i;
      end
      if (k < 1) begin
        ri_log::error({what, ": the scale table's load is not queued"});
        continue;
      end
      while (pending.size() > k) begin
        rest.push_front(pending.pop_back());
        rest_irq.push_front(pending_irq.pop_back());
      end
      submit();
      wait_done();
      inj_arm(T_SPM, mask);
      env.model.inject_spm(mask);
      pending = rest;
      pending_irq = rest_irq;
      run4(l, ri_gen_wmat::SP_RAND50, what, CPL_POISONED);
      expect_class(l, ERR_SPM_UE, what);
      check_arm(what, 0);
      check_capture(what, ERR_SPM_UE, SRC_SPM);
      pois_out(l, 0, 3, l.pixels(), n, nin, nout, all);
      ri_log::info($sformatf("%s: %0d of %0d outputs poisoned in the model, %0d in block row 0",
                             what, n, all, nin));
      if (nin == 0 || nout != 0)
        ri_log::error($sformatf("%s: the model poisons %0d outputs of block row 0 and %0d %s",
                                what, nin, nout,
                                "in other lanes (the record poisons block row 0)"));
    end
  endtask

  task part_fifo29();
    for (int ph = 0; ph < 3; ph++) begin
      ri_layer l;
      bit      ctrl = (ph == 2);
      bit      dt = (ph == 1);
      int      gs = 32 << $urandom_range(1);
      int      n;
      int      nin;
      int      nout;
      int      all;
      string   fld;
      string   what;
      if (ctrl) fld = "control";
      else fld = "data";
      what = $sformatf("scale-record queue %s W4A%0d G=%0d", fld, dt ? 16 : 8, gs);
      l = mk_mm(gs, 2, (CFG.NUM_LANES < 16) ? 12 : 24, dt);
      clear_capture();
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      if (ctrl) begin
        // the aborted command's outputs are undefined: no store of them
        void'(pending.pop_back());
        void'(pending_irq.pop_back());
      end
      inj_arm(T_FIFO, 73'(FID_WSD_SCQ) | (73'(ctrl) << INJ_FIFO_CTRL_BIT));
      env.model.inject_fifo(FID_WSD_SCQ, ctrl);
      if (!ctrl) begin
        run4(l, ri_gen_wmat::SP_RAND50, what, CPL_POISONED);
        expect_class(l, ERR_FIFO_DATA, what);
        pois_out(l, 0, 3, CFG.NUM_LANES, n, nin, nout, all);
        ri_log::info($sformatf("%s: %0d of %0d outputs poisoned in the model, %0d %s", what, n,
                               all, nin, "of block row 0 in the first pixel group"));
        if (nin == 0 || nout != 0)
          ri_log::error($sformatf("%s: the model poisons %0d outputs of the first fold and %0d %s",
                                  what, nin, nout,
                                  "in other lanes (the first record poisons one fold)"));
      end else begin
        submit();
        expect_status(l, CPL_ABORTED, what);
        expect_class(l, ERR_FIFO_CTRL, what);
        wait_done();
      end
      check_arm(what, 0);
      check_capture(what, ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA, SRC_WSD);
    end
  endtask

  task part_fifo30();
    for (int ph = 0; ph < 2; ph++) begin
      ri_layer l;
      bit      dt = (ph == 1);
      int      gs = 32 << $urandom_range(1);
      int      n;
      int      nin;
      int      nout;
      int      all;
      string   what;
      what = $sformatf("scale-record buffer (field bit %0d) W4A%0d G=%0d", ph, dt ? 16 : 8, gs);
      l = mk_mm(gs, 2, (CFG.NUM_LANES < 16) ? 12 : 24, dt);
      clear_capture();
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      inj_arm(T_FIFO, 73'(FID_BSCH_SCB) | (73'(ph) << INJ_FIFO_CTRL_BIT));
      env.model.inject_fifo(FID_BSCH_SCB, ph[0]);
      run4(l, ri_gen_wmat::SP_RAND50, what, CPL_POISONED);
      expect_class(l, ERR_FIFO_DATA, what);
      pois_out(l, 0, 3, CFG.NUM_LANES, n, nin, nout, all);
      ri_log::info($sformatf("%s: %0d of %0d outputs poisoned in the model, %0d %s", what, n,
                             all, nin, "of block row 0 in the first pixel group"));
      if (nin == 0 || nout != 0)
        ri_log::error($sformatf("%s: the model poisons %0d outputs of the first fold and %0d %s",
                                what, nin, nout,
                                "in other lanes (the first record poisons one fold)"));
      check_arm(what, 0);
      check_capture(what, ERR_FIFO_DATA, SRC_BSCH);
    end
  endtask

  task part_acc();
    for (int ph = 0; ph < 3; ph++) begin
      ri_layer l;
      bit      fold = (ph == 2);
      bit      dt = (ph != 0);
      int      gs;
      int      n;
      int      nin;
      int      nout;
      int      all;
      string   what;
      if (fold) gs = 32;
      else if (CFG.NUM_LANES < 16) gs = 32;
      else gs = dt ? 64 : 128;
      if (fold) what = "fold";
      else what = "partial write";
      what = $sformatf("accumulator injection, %s first, W4A%0d G=%0d", what, dt ? 16 : 8, gs);
      l = mk_mm(gs, 1, fold ? 16 : ((CFG.NUM_LANES < 16) ? 24 : 28), dt);
      if (!fold && ri_int4_img::ks_cols(l) * 4 >= gs)
        ri_log::error({what, ": the group has one K-slice"});
      hook_kind = fold ? HK_ACC_S : HK_ACC_P;
      clear_capture();
      l = queue4(l, ri_gen_wmat::SP_RAND50, what);
      hook_kind = HK_NONE;
      inj_arm(T_ACC, 73'h18);
      env.model.inject_acc(40'h18);
      run4(l, ri_gen_wmat::SP_RAND50, what, CPL_POISONED);
      expect_class(l, ERR_ACC_UE, what);
      check_arm(what, 0);
      check_capture(what, ERR_ACC_UE, SRC_ACC);
      pois_out(l, 0, 0, 1, n, nin, nout, all);
      ri_log::info($sformatf("%s: %0d of %0d outputs poisoned in the model, %0d %s", what, n,
                             all, nin, "of them channel 0 of the first pixel"));
      if (nin != 1 || nout != 0)
        ri_log::error($sformatf("%s: the model poisons channel 0 of pixel 0 %0d times and %0d %s",
                                what, nin, nout,
                                "outputs in other lanes (expected that output only)"));
    end
  endtask

  virtual task body();
    read_args();
    fork
      prb4.run();
    join_none
    case (part)
      "scale_ue": part_scale_ue();
      "fifo29":   part_fifo29();
      "fifo30":   part_fifo30();
      "acc":      part_acc();
      default:    ri_log::error({"int4_err: unknown +PART=", part});
    endcase
  endtask
endclass
