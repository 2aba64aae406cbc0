// ri_test_cov_ovl: the abort paths of command overlap (compute dataflow chapter, Command
// overlap, Errors; errors chapter, Two commands in flight). Command A is a resident 1x1
// INT8 convolution whose post-processor work per pixel group (4*E rows, one row per cycle)
// is several times its compute (one non-zero per tile, one input tile column), so the
// post-processor still drains A's last two banks for hundreds of cycles after B, an
// independent resident INT8 convolution with wait_prev = 0 submitted with it, has been
// dispatched. A probe thread samples, in one place every core cycle, the executing
// command's tag (STATUS tag: the front command), the records handed to the writer, the
// error reports, software-abort and flush pulses and MAC issue cycles. Two commands are in
// flight at an event when the front tag is B's and A's record has not been handed over;
// each part fails unless its event came in that state.
//   +PART=a_abort: once B is the front command, a single shot is armed on the control
//     field of the post-processor's drain buffer (FIFO ID 20): the next entry written is
//     A's, the report (VPP, FIFO_CTRL) belongs to A, A aborts with B started. A's record is
//     ABORTED, FIFO_CTRL; B runs again from its descriptor: after A's record the MAC array
//     issues exactly the model's slot-group count of B, B's record and outputs against the
//     model, one flush.
//   +PART=b_abort: ERR_POLICY.SPM_UE alone; B's first input word is stored with two data
//     bits flipped (scratchpad injection), so B's first window fill reads an uncorrectable
//     word while A drains. B's abort waits: no flush before A's record, A's record and
//     outputs against the model, then B's record ABORTED, SPM_UE at that word.
//   +PART=sw_abort: once B is the front command, CTRL.SW_ABORT: both records ABORTED,
//     SW_ABORT, in ring order, one flush.
//   +PART=ab_abort: B's uncorrectable input word of b_abort (its abort waits), and once
//     that report has come with two commands in flight, the drain-buffer shot of a_abort:
//     A aborts while B's own abort is pending, so B does not run again: A's record
//     ABORTED, FIFO_CTRL, then B's ABORTED, SPM_UE; no MAC issue after A's record, one
//     flush, before A's record.
class ri_test_cov_ovl extends ri_test_err_base;
  typedef struct {
    longint t;
    int     idx;    // ERRI_* index, -1 for a software-abort pulse
    int     cls;
    int     front;  // front command's tag in that cycle
    bit     a_rec;  // A's record handed over before or in that cycle
  } evt_s;

  string  part                                                                   = "a_abort";
  int     tag_a;
  int     tag_b;
  bit     tracing;
  evt_s   evts                                                              [$];
  longint flush_t                                                           [$];
  bit     flush_a_rec                                                       [$];
  longint t_rec_a;
  int     n_mac_b_after;  // MAC issue cycles after A's record (front tag B)

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
    max_cycles = 1500000;
  endfunction

  // Samples the probes of ri_irq_if in one thread, so that the tag, the record hand-over
  // and the events of one cycle are compared on the same clock edge.
  task trace();
    bit a_rec = 0;
    while (tracing) begin
      int front;
      @(posedge env.axi_vif.clk);
      front = int'(env.irq_vif.p_cur_tag);
      if (env.irq_vif.p_rec_take === 1'b1 && int'(env.irq_vif.p_rec_tag) == tag_a && !a_rec) begin
        a_rec   = 1;
        t_rec_a = env.cycle();
      end
      for (int i = 0; i < 8; i++)
      if (env.irq_vif.p_err_valid[i] === 1'b1)
        evts.push_back('{t: env.cycle(), idx: i, cls: int'(env.irq_vif.p_err_cls[i]),
                       front: front, a_rec: a_rec});
      if (env.irq_vif.p_sw_abort === 1'b1)
        evts.push_back('{t: env.cycle(), idx: -1, cls: ERR_SW_ABORT, front: front, a_rec: a_rec
                       });
      if (env.irq_vif.p_flush === 1'b1) begin
        flush_t.push_back(env.cycle());
        flush_a_rec.push_back(a_rec);
      end
      if (env.irq_vif.p_mac_valid === 1'b1 && a_rec && front == tag_b) n_mac_b_after++;
    end
  endtask

  // Waits until B is the front command while A's record is still to come.
  task wait_two(string what);
    longint c0 = env.cycle();
    forever begin
      @(posedge env.axi_vif.clk);
      if (int'(env.irq_vif.p_cur_tag) == tag_b && t_rec_a < 0) break;
      if (env.cycle() - c0 > 200000 || t_rec_a >= 0) begin
        ri_log::error(
            $sformatf(
            "%s: B (tag %04h) never front while A (tag %04h) in flight", what, tag_b, tag_a));
        return;
      end
    end
    ri_log::info($sformatf("%s: B front, A in flight at cycle %0d", what, env.cycle()));
  endtask

  // Waits until a report of index idx and class cls has come with two commands in flight.
  task wait_evt(string what, int idx, int cls);
    longint c0 = env.cycle();
    forever begin
      @(posedge env.axi_vif.clk);
      foreach (evts[i])
      if (evts[i].idx == idx && evts[i].cls == cls) begin
        if (evts[i].front != tag_b || evts[i].a_rec)
          ri_log::error($sformatf("%s: report at %0d with one command in flight", what, evts[i].t));
        else ri_log::info($sformatf("%s: report at %0d, two in flight", what, evts[i].t));
        return;
      end
      if (env.cycle() - c0 > 200000) begin
        ri_log::error($sformatf("%s: no report of class %0d", what, cls));
        return;
      end
    end
  endtask

  // The first event of ERRI_* index idx (-1: software abort) and class cls; fails unless
  // it came with two commands in flight.
  function bit two_in_flight(string what, int idx, int cls, output longint t);
    t = -1;
    foreach (evts[i])
    if (evts[i].idx == idx && evts[i].cls == cls) begin
      t = evts[i].t;
      ri_log::info($sformatf(
                   "%s: event at cycle %0d, front tag %04h, A's record %s",
                   what,
                   t,
                   evts[i].front,
                   evts[i].a_rec ? "handed over" : "pending"
                   ));
      if (evts[i].front != tag_b || evts[i].a_rec) begin
        ri_log::error(
            $sformatf(
            "%s: situation not reached: the event came with %s", what, "one command in flight"));
        return 0;
      end
      return 1;
    end
    ri_log::error($sformatf("%s: no event of index %0d class %0d seen", what, idx, cls));
    return 0;
  endfunction

  function void check_flush(string what, bit after_a);
    if (flush_t.size() != 1)
      ri_log::error($sformatf("%s: %0d flush pulses, expected 1", what, flush_t.size()));
    else if (after_a && !flush_a_rec[0])
      ri_log::error($sformatf(
                    "%s: flush at %0d before A's record (%0d): B's abort not deferred",
                    what,
                    flush_t[0],
                    t_rec_a
                    ));
    else if (!after_a && flush_a_rec[0])
      ri_log::error($sformatf("%s: flush at %0d after A's record (%0d)", what, flush_t[0], t_rec_a
                    ));
  endfunction

  // A resident 1x1 INT8 convolution: operands generated, loaded by DMA (queued), the
  // compute descriptor returned (not queued).
  function bit [DESC_BITS-1:0] place(ri_layer l, ri_gen_wmat::sparsity_e sp);
    ri_wmat       w;
    byte unsigned act                               [];
    byte unsigned img                               [];
    byte unsigned par                               [];
    byte unsigned outi                              [];
    byte unsigned guard                             [];
    int           tiles;
    int           vbytes;
    int           out_n = l.out_h * l.out_row_pitch;
    w = ri_gen_wmat::gen(l.out_c, 1, l.cp(), l.in_c, 0, sp);
    ri_bbcsr::encode(w, 0, img, tiles, vbytes, 0);
    ri_gen_params::gen(l.out_c, l.kdim(), par);
    act = new[l.in_h * l.in_row_pitch];
    foreach (act[i]) act[i] = 8'($urandom);
    outi = new[out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    l.in_base      = spm_alloc(act.size());
    l.wt_base      = spm_alloc(img.size());
    l.param_base   = spm_alloc(par.size());
    l.out_base     = spm_alloc(out_n);
    l.wt_tiles     = tiles;
    l.wt_val_bytes = vbytes;
    l.tag          = tag_next++;
    load_blob(l.in_base, act);
    load_blob(l.wt_base, img);
    load_blob(l.param_base, par);
    load_blob(l.out_base, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    ri_log::info($sformatf(
                 "overlap abort: layer tag %04h wait_prev %0d %s", l.tag, l.wait_prev, l.sprint()));
    return l.to_bits();
  endfunction

  virtual task body();
    ri_layer                 a;
    ri_layer                 b;
    bit      [DESC_BITS-1:0] da;
    bit      [DESC_BITS-1:0] db;
    int                      ent = int'(acc_entries(CFG));  // accumulator entries per bank
    int                      ia;
    int                      ib;
    int                      cmd_b;
    longint                  t;
    // A: 4*E output channels (one pass, E entries per job), 3 pixel groups, one tile column
    a           = conv1x1(3 * CFG.NUM_LANES / 4, 4, 4, 4 * ent);
    // B: two pixel groups, 16 input and 16 output channels, independent of A
    b           = conv1x1(2 * CFG.NUM_LANES / 4, 4, 16, 16);
    b.wait_prev = 0;
    spm_next    = 0;
    da          = place(a, ri_gen_wmat::SP_SINGLE);
    db          = place(b, ri_gen_wmat::SP_RAND50);
    tag_a       = a.tag;
    tag_b       = b.tag;
    t_rec_a     = -1;
    submit(0);
    wait_done();
    if (part == "b_abort" || part == "ab_abort") begin
      set_policy(1 << 2);
      plant(b.in_base, 73'h3);
    end
    if (part == "a_abort" || part == "ab_abort") begin
      // masks written while disarmed (refused while armed); only INJ_CTRL is written later
      env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
      env.apb.wr(REG_INJ_MASK_LO, 32'(FID_VPP_DRAIN) | (32'h1 << INJ_FIFO_CTRL_BIT));
      env.apb.wr(REG_INJ_MASK_HI, 32'h0);
      env.apb.wr(REG_INJ_MASK_X, 32'h0);
    end
    clear_first();
    ia = next_idx();
    ib = ia + 1;
    add(da);
    add(db);
    tracing = 1;
    fork
      trace();
    join_none
    submit();
    cmd_b = env.model.exp_cpl[rec_k(ib)].cmd;
    case (part)
      "a_abort": begin
        set_rec(rec_k(ia), CPL_ABORTED, ERR_FIFO_CTRL);
        spm_undef(a.out_base, a.out_h * a.out_row_pitch);
        wait_two(part);
        env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TGT_FIFO));
      end
      "b_abort": begin
        set_rec(rec_k(ib), CPL_ABORTED, ERR_SPM_UE);
        spm_undef(b.out_base, b.out_h * b.out_row_pitch);
      end
      "ab_abort": begin
        set_rec(rec_k(ia), CPL_ABORTED, ERR_FIFO_CTRL);
        set_rec(rec_k(ib), CPL_ABORTED, ERR_SPM_UE);
        spm_undef(a.out_base, a.out_h * a.out_row_pitch);
        spm_undef(b.out_base, b.out_h * b.out_row_pitch);
        wait_evt(part, ERRI_SPM, ERR_SPM_UE);
        env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TGT_FIFO));
      end
      "sw_abort": begin
        set_rec(rec_k(ia), CPL_ABORTED, ERR_SW_ABORT);
        set_rec(rec_k(ib), CPL_ABORTED, ERR_SW_ABORT);
        spm_undef(a.out_base, a.out_h * a.out_row_pitch);
        spm_undef(b.out_base, b.out_h * b.out_row_pitch);
        wait_two(part);
        env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
      end
      default: ri_log::error({"unknown +PART=", part});
    endcase
    wait_done();
    tracing = 0;
    case (part)
      "a_abort": begin
        int ng = env.model.cmd_groups.exists(cmd_b) ? env.model.cmd_groups[cmd_b] : -1;
        check_applied("drain-buffer injection");
        void'(two_in_flight("A aborts with B started", ERRI_VPP, ERR_FIFO_CTRL, t));
        check_rec("A aborts with B started", ia, CPL_ABORTED, ERR_FIFO_CTRL);
        check_first("A aborts with B started", ERR_FIFO_CTRL, SRC_VPP);
        check_flush(part, 0);
        ri_log::info($sformatf(
                     "B after A's record: %0d MAC issue cycles, model %0d groups", n_mac_b_after, ng
                     ));
        if (ng <= 0 || n_mac_b_after != ng)
          ri_log::error($sformatf(
                        "B did not run again in full: %0d MAC issue cycles after %s %0d",
                        n_mac_b_after,
                        "A's record, model slot groups",
                        ng
                        ));
        store_blob(b.out_base, b.out_h * b.out_row_pitch);
      end
      "b_abort": begin
        void'(two_in_flight("B aborts while A drains", ERRI_SPM, ERR_SPM_UE, t));
        check_rec("B aborts while A drains", ib, CPL_ABORTED, ERR_SPM_UE, 1, b.in_base);
        check_first("B aborts while A drains", ERR_SPM_UE, SRC_SPM, 1, b.in_base, 32'hFF, 0);
        check_flush(part, 1);
        store_blob(a.out_base, a.out_h * a.out_row_pitch);
      end
      "ab_abort": begin
        longint t2;
        bit     ok_b;
        bit     ok_a;
        check_applied("drain-buffer injection");
        ok_b = two_in_flight("B's abort pending", ERRI_SPM, ERR_SPM_UE, t);
        ok_a = two_in_flight("A aborts with B's abort pending", ERRI_VPP, ERR_FIFO_CTRL, t2);
        if (ok_a && ok_b && t2 <= t)
          ri_log::error($sformatf("A's report (%0d) not after B's (%0d)", t2, t));
        check_first("A aborts with B's abort pending", ERR_SPM_UE, SRC_SPM, 1, b.in_base);
        check_rec("A aborts with B's abort pending, A", ia, CPL_ABORTED, ERR_FIFO_CTRL);
        check_rec("A aborts with B's abort pending, B", ib, CPL_ABORTED, ERR_SPM_UE, 1, b.in_base);
        check_flush(part, 0);
        if (n_mac_b_after != 0)
          ri_log::error($sformatf(
                        "B ran again with an abort of its own: %0d MAC issue %s",
                        n_mac_b_after,
                        "cycles after A's record"
                        ));
      end
      "sw_abort": begin
        void'(two_in_flight("software abort, two in flight", -1, ERR_SW_ABORT, t));
        check_rec("software abort, A", ia, CPL_ABORTED, ERR_SW_ABORT);
        check_rec("software abort, B", ib, CPL_ABORTED, ERR_SW_ABORT);
        check_first("software abort", ERR_SW_ABORT, SRC_CP);
        check_flush(part, 0);
      end
      default: ;
    endcase
    // a clean command afterwards (and the surviving command's outputs)
    store_blob(b.in_base + WBY, WBY);
    submit();
    wait_done();
  endtask
endclass
