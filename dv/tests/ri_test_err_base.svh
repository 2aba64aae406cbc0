// ri_test_err_base: common helpers of the error-path tests. The reference model predicts
// the records, error reports, first-error capture (check_log) and interrupt events
// (check_irq_status) of the descriptor and format checks, read and write responses,
// RPOISON, ERR_POLICY, withheld responses against the watchdog and drain limits, software
// aborts (env.model.sw_abort before the doorbell), scratchpad and accumulator injection
// (plant, env.model.inject_spm/inject_acc), internal FIFO parity injection
// (arm_fifo: env.model.inject_fifo), descriptor-queue parity (env.model.inject_dq), the
// scrubber (env.model.scrub_read, from the probe's scrubber grants) and the order of
// reports that meet in one cycle (env.model.observed_reports, from the probe's report
// cycles); the tests hand it the registers through set_policy, set_limits, clear_first
// and irq_clear. Where a test still sets an expected record from the errors chapter
// (set_rec) it says why. Each checked error is sampled into the error coverage.
class ri_test_err_base extends ri_test_base;
  localparam int unsigned INJ_TGT_SPM = 1;
  localparam int unsigned INJ_TGT_ACC = 2;
  localparam int unsigned INJ_TGT_DQ = 3;
  localparam int unsigned INJ_TGT_FIFO = 4;
  localparam int unsigned INJ_TGT_RDATA = 5;
  int policy;  // ERR_POLICY in force

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // ---------------------------------------------------------------- registers
  task set_policy(int p);
    policy = p;
    env.model.set_policy(p);
    env.apb.wr(REG_ERR_POLICY, 32'(p));
  endtask

  // WDOG_RD, WDOG_WR and DRAIN_LIMIT, written and handed to the model.
  task set_limits(int wd_rd, int wd_wr, int drain);
    env.model.set_limits(wd_rd, wd_wr, drain);
    env.apb.wr(REG_WDOG_RD, 32'(wd_rd));
    env.apb.wr(REG_WDOG_WR, 32'(wd_wr));
    env.apb.wr(REG_DRAIN_LIMIT, 32'(drain));
  endtask

  // ERR_CLEAR.CAPTURE after every submitted command completed (the model's capture too).
  task clear_first();
    env.model.elog.clear_capture();
    env.apb.wr(REG_ERR_CLEAR, 32'h1);
  endtask

  // Compares the first-error capture with the model's prediction and samples the
  // coverage with what was read.
  task check_log(string what);
    bit [31:0] f0;
    bit [31:0] f1;
    bit [31:0] f2;
    bit [31:0] f3;
    rd(REG_ERR_FIRST0, f0);
    rd(REG_ERR_FIRST1, f1);
    rd(REG_ERR_FIRST2, f2);
    rd(REG_ERR_FIRST3, f3);
    ri_log::info($sformatf("%s: ERR_FIRST %08h %08h %08h %08h", what, f0, f1, f2, f3));
    void'(env.model.elog.check(what, f0, f1, f2, f3));
    if (f0[0]) env.ecov.sample_err(int'(f0[11:8]), int'(f0[15:12]), policy, -1);
  endtask

  // Compares IRQ_STATUS DONE, FATAL and CMD_ERR with the model's interrupt events.
  task check_irq_status(string what);
    bit [31:0] v;
    bit [ 3:0] e = env.model.exp_irq_status();
    bit [ 3:0] m = 4'((1 << IRQ_DONE) | (1 << IRQ_FATAL) | (1 << IRQ_CMD_ERR));
    rd(REG_IRQ_STATUS, v);
    if (((v[3:0] ^ e) & m) != 0)
      ri_log::error($sformatf("%s: IRQ_STATUS %08h, model expects %01h under %01h", what, v, e,
                              m));
  endtask

  task rd(bit [11:0] a, output bit [31:0] v);
    env.apb.rd(a, v);
  endtask

  // Checks the first-error capture: valid, class, source, and (when chk_addr) the address
  // and (when info_mask is non-zero) the detail bits under the mask.
  task check_first(string what, int cls, int src, bit chk_addr = 0, longint addr = 0,
                   bit [31:0] info_mask = 0, bit [31:0] info = 0);
    bit [31:0] f0;
    bit [31:0] f1;
    bit [31:0] f2;
    bit [31:0] f3;
    rd(REG_ERR_FIRST0, f0);
    rd(REG_ERR_FIRST1, f1);
    rd(REG_ERR_FIRST2, f2);
    rd(REG_ERR_FIRST3, f3);
    ri_log::info($sformatf("%s: ERR_FIRST %08h %08h %08h %08h", what, f0, f1, f2, f3));
    if (!f0[0] || int'(f0[11:8]) != cls || (src >= 0 && int'(f0[15:12]) != src))
      ri_log::error($sformatf("%s: ERR_FIRST0 %08h, expected valid class %0d source %0d", what,
                              f0, cls, src));
    if (chk_addr && {f2[7:0], f1} != 40'(addr))
      ri_log::error($sformatf("%s: first-error address %02h%08h, expected %010h", what, f2[7:0],
                              f1, addr));
    if ((f3 & info_mask) != (info & info_mask))
      ri_log::error($sformatf("%s: ERR_FIRST3 %08h, expected %08h under mask %08h", what, f3,
                              info, info_mask));
    env.ecov.sample_err(int'(f0[11:8]), int'(f0[15:12]), policy, -1);
  endtask

  // IRQ_STATUS bits cleared (write one to clear), in the block and the model.
  task irq_clear(bit [31:0] v);
    env.apb.wr(REG_IRQ_STATUS, v);
    env.model.irq_clear(v);
  endtask

  // Arms a single-shot INJ_FIFO injection on storage id (field bit ctrl) in the block and
  // the model; ARM is cleared first (the register file refuses a mask write while armed).
  task arm_fifo(int id, bit ctrl);
    env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
    env.model.inject_fifo_off();
    arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << INJ_FIFO_CTRL_BIT));
    env.model.inject_fifo(id, ctrl);
  endtask

  // INJ_CTRL.ARM against the model: a shot the model applied is cleared by the block, one
  // whose storage no command wrote is still armed.
  task check_armed(string what);
    bit [31:0] v;
    rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM] != env.model.fifo_inj_armed)
      ri_log::error($sformatf("%s: INJ_CTRL %08h, model expects ARM %0d", what, v,
                              env.model.fifo_inj_armed));
  endtask

  // Records whose poison count the model does not predict (a data-field FIFO error:
  // which lanes it poisons is a cycle-level event) are judged by the scoreboard without
  // it; bytes whose poison the model does not predict are compared here by value (the
  // model's value, or for an aborted command the value it computed, when written;
  // returns the number of such bytes stored with WPOISON) and left out of the
  // scoreboard's image check (an aborted command's bytes stay optional).
  function int pois_dc_check(string what);
    int npois = 0;
    int nbad = 0;
    foreach (env.model.exp_cpl[k]) if (env.model.exp_cpl[k].pc_dc)
      env.sb.pc_loose[env.model.exp_cpl[k].cmd] = 1;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn t = env.mon.wr_log[i];
      foreach (t.bytes[a]) begin
        if (!env.model.exp_pois_dc.exists(a)) continue;
        if (env.model.exp_wr.exists(a)) begin
          if (t.bytes[a] != env.model.exp_wr[a]) nbad++;
        end else if (env.model.exp_part_v.exists(a)) begin
          if (t.bytes[a] != env.model.exp_part_v[a]) nbad++;
        end else nbad++;
        if (t.pois[a]) npois++;
      end
    end
    foreach (env.model.exp_pois_dc[a]) begin
      if (env.model.exp_wr.exists(a)) env.model.exp_dontcare[a] = 1;
      else if (env.model.exp_part_v.exists(a)) env.sb.maybe_wr[a] = 1;
    end
    ri_log::info($sformatf("%s: %0d bytes of unpredicted poison: %0d stored poisoned, %0d %s",
                           what, env.model.exp_pois_dc.num(), npois, nbad, "values wrong"));
    if (nbad != 0)
      ri_log::error($sformatf("%s: %0d stored bytes differ from the model", what, nbad));
    return npois;
  endfunction

  // Checks the written record of ring index idx against the model's expectation (status,
  // class when predicted, detail and address under the model's don't-care bits).
  function void check_model_rec(string what, int idx);
    ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx)];
    check_rec(what, idx, int'(e.rec.status),
              e.check_class ? int'(e.rec.err_class) : -1, e.check_detail && !e.addr_dc,
              {e.rec.err_addr_hi, e.rec.err_addr_lo}, e.check_detail ? ~e.info_dc : 0,
              e.rec.err_info);
  endfunction

  // The case a test provokes, with the expected values from the model: the model's record
  // of ring index idx must have status and class cls (cls < 0: any), which checks the
  // stimulus (a test whose fault missed its target fails here), then the written record
  // is compared with the model's (check_model_rec: class, detail and address where the
  // model predicts them).
  function void check_case(string what, int idx, int status, int cls);
    ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx)];
    if (int'(e.rec.status) != status || (cls >= 0 && int'(e.rec.err_class) != cls))
      ri_log::error($sformatf({"%s: the model predicts record %0d status %0d class %0d; the ",
                               "test provokes status %0d class %0d"}, what, idx, e.rec.status,
                              e.rec.err_class, status, cls));
    check_model_rec(what, idx);
  endfunction

  // Likewise for the first-error capture: the model must predict a capture of class cls
  // from source src (src < 0: any) as the first report, then the capture is compared with
  // the model's (check_log).
  task check_log_case(string what, int cls, int src);
    int          valid;
    int          multi;
    ri_err_rep_s e;
    env.model.elog.capture(valid, e, multi);
    if (valid != 1 || e.cls != cls || (src >= 0 && e.src != src))
      ri_log::error($sformatf({"%s: the model predicts a capture valid %0d class %0d source ",
                               "%0d; the test provokes class %0d source %0d"}, what, valid,
                              e.cls, e.src, cls, src));
    check_log(what);
  endtask

  // ---------------------------------------------------------------- expectations
  // Index in the model's expected records of the latest record for ring index idx.
  function int rec_k(int idx);
    for (int k = env.model.exp_cpl.size() - 1; k >= 0; k--)
      if (env.model.exp_cpl[k].rec.desc_index == 16'(idx)) return k;
    ri_log::error($sformatf("no expected record for ring index %0d", idx));
    return 0;
  endfunction

  function longint slot(int idx);
    return cpl_base + 32 * (idx & ((1 << ring_log2) - 1));
  endfunction

  // Replaces the expected status and first error of record k (the specification's outcome
  // for a fault the model does not see) and rewrites its expected bytes.
  function void set_rec(int k, int status, int cls, bit chk_detail = 0, bit [31:0] info = 0,
                        longint addr = 0, int pc = -1);
    ri_exp_cpl_s       c = env.model.exp_cpl[k];
    bit [CPL_BITS-1:0] rb;
    longint            ca = slot(int'(c.rec.desc_index));
    if (status == CPL_ABORTED && c.rec.status != CPL_ABORTED) env.model.n_cmd_err++;
    c.rec.status = 8'(status);
    c.rec.err_class = 8'(cls);
    c.rec.err_info = info;
    c.rec.err_addr_lo = addr[31:0];
    c.rec.err_addr_hi = addr[39:32];
    if (status != CPL_POISONED) c.rec.poison_count = 0;
    if (pc >= 0) c.rec.poison_count = pc;
    c.check_detail = chk_detail;
    c.check_class = 1;
    env.model.exp_cpl[k] = c;
    rb = c.rec;
    for (int i = 0; i < CPL_BYTES; i++) begin
      env.model.exp_wr[ca+i] = rb[8*i+:8];
      if (i >= 4 && i < 15) begin
        if (chk_detail) env.model.exp_dontcare.delete(ca + i);
        else env.model.exp_dontcare[ca+i] = 1;
      end
    end
  endfunction

  // The external bytes command cmd writes become undefined (an aborted store).
  function void outputs_maybe(int cmd);
    longint unsigned a[$];
    longint lo = cpl_base;
    longint hi = cpl_base + 32 * (1 << ring_log2);
    foreach (env.model.exp_wr_cmd[x])
      if (env.model.exp_wr_cmd[x] == cmd && !(x >= lo && x < hi)) a.push_back(x);
    foreach (a[i]) begin
      env.sb.maybe_wr[a[i]] = 1;
      env.model.exp_wr.delete(a[i]);
      env.model.exp_wr_cmd.delete(a[i]);
      env.model.exp_wr_pois.delete(a[i]);
      env.model.exp_dontcare.delete(a[i]);
    end
  endfunction

  // Scratchpad bytes an aborted load may or may not have written: undefined for the model.
  function void spm_undef(int a, int n);
    for (int i = a; i < a + n && i < CFG.SPM_BYTES; i++) env.model.spm_def[i] = 0;
  endfunction

  // Expected records from ring index idx on are never written (fatal error): they are
  // removed with their output bytes and the consumer index stops at idx.
  function void no_records_from(int idx);
    ri_exp_cpl_s keep[$];
    foreach (env.model.exp_cpl[k]) begin
      ri_exp_cpl_s c = env.model.exp_cpl[k];
      int d = int'(c.rec.desc_index);
      if (((d - idx) & 16'hFFFF) < ((prod - idx) & 16'hFFFF)) begin
        longint ca = slot(d);
        outputs_maybe(c.cmd);
        for (int i = 0; i < CPL_BYTES; i++) begin
          env.model.exp_wr.delete(ca + i);
          env.model.exp_dontcare.delete(ca + i);
          env.sb.maybe_wr[ca+i] = 1;
        end
        if (c.irq_en) env.model.n_irq_done--;
      end else keep.push_back(c);
    end
    env.model.exp_cpl = keep;
    env.model.cons = idx & 16'hFFFF;
  endfunction

  // The record of command cmd as written, from the bus monitor.
  function bit written_rec(int cmd, output cpl_rec_t r);
    env.sb.collect_records();
    if (!env.sb.seen_rec.exists(cmd)) return 0;
    r = env.sb.seen_rec[cmd];
    return 1;
  endfunction

  // Checks the written record of ring index idx against status and class (cls < 0: any;
  // and the address when chk_addr, detail bits under info_mask) and samples the coverage.
  function void check_rec(string what, int idx, int status, int cls, bit chk_addr = 0,
                          longint addr = 0, bit [31:0] info_mask = 0, bit [31:0] info = 0);
    cpl_rec_t r;
    int k = rec_k(idx);
    if (!written_rec(env.model.exp_cpl[k].cmd, r)) begin
      ri_log::error($sformatf("%s: record %0d not written", what, idx));
      return;
    end
    ri_log::info($sformatf("%s: record %0d status %0d class %0d info %08h addr %02h%08h",
                           what, idx, r.status, r.err_class, r.err_info, r.err_addr_hi,
                           r.err_addr_lo));
    if (int'(r.status) != status || (cls >= 0 && int'(r.err_class) != cls))
      ri_log::error($sformatf("%s: record %0d status %0d class %0d, expected %0d %0d", what, idx,
                              r.status, r.err_class, status, cls));
    if (chk_addr && {r.err_addr_hi, r.err_addr_lo} != 40'(addr))
      ri_log::error($sformatf("%s: record %0d err_addr %02h%08h, expected %010h", what, idx,
                              r.err_addr_hi, r.err_addr_lo, addr));
    if ((r.err_info & info_mask) != (info & info_mask))
      ri_log::error($sformatf("%s: record %0d err_info %08h, expected %08h under mask %08h",
                              what, idx, r.err_info, info, info_mask));
    env.ecov.sample_err(int'(r.err_class), -1, policy, int'(r.status));
  endfunction

  // Arms a single-shot injection (target, 73-bit mask) and leaves it armed.
  task arm(int target, bit [72:0] mask, bit every = 0);
    env.apb.wr(REG_INJ_MASK_LO, mask[31:0]);
    env.apb.wr(REG_INJ_MASK_HI, mask[63:32]);
    env.apb.wr(REG_INJ_MASK_X, 32'(mask[72:64]));
    env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | (every << INJ_EVERY) | target));
  endtask

  // Checks that a single shot was applied (INJ_CTRL.ARM cleared by the block).
  task check_applied(string what);
    bit [31:0] v;
    rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM]) ri_log::error($sformatf("%s: INJ_CTRL %08h still armed", what, v));
  endtask

  // Loads one word (random data) at scratchpad word address a with a single-shot
  // scratchpad injection of mask: the stored sub-word 0 has those codeword bits flipped
  // (the model is told the same).
  task plant(int a, bit [72:0] mask);
    arm(INJ_TGT_SPM, mask);
    env.model.inject_spm(mask);
    void'(load_to(a, WBY));
    submit();
    wait_done();
    check_applied("scratchpad injection");
  endtask

  // ---------------------------------------------------------------- flow
  // Ring index the next queued descriptor will get.
  function int next_idx();
    return (prod + pending.size()) & 16'hFFFF;
  endfunction

  // Polls RING_CONS until it equals n (16 bits).
  task wait_cons(int n, longint timeout = 200000);
    bit [31:0] v;
    longint c0 = env.cycle();
    forever begin
      env.apb.rd(REG_RING_CONS, v);
      if (v[15:0] == 16'(n)) break;
      if (env.cycle() - c0 > timeout) begin
        ri_log::error($sformatf("RING_CONS %0d did not reach %0d", v[15:0], n));
        break;
      end
      repeat (20) @(posedge env.apb_vif.pclk);
    end
  endtask

  // Polls STATUS until the command with the tag executes (BUSY and STATUS.tag).
  task wait_exec(int tag, longint timeout = 100000);
    bit [31:0] v;
    longint c0 = env.cycle();
    do begin
      env.apb.rd(REG_STATUS, v);
      if (env.cycle() - c0 > timeout) begin
        ri_log::error($sformatf("command %04h never seen executing", tag));
        return;
      end
    end while (!(v[0] && v[31:16] == 16'(tag)));
  endtask

  // A small INT8 1x1 convolution (h x w pixels, c inputs, m outputs), HWC with packed
  // pitches.
  function ri_layer conv1x1(int h, int w, int c, int m);
    ri_layer l = new();
    l.mode = MODE_CONV;
    l.in_h = h;
    l.in_w = w;
    l.in_c = c;
    l.out_h = h;
    l.out_w = w;
    l.out_c = m;
    l.in_pix_pitch = l.cp();
    l.in_row_pitch = l.cp() * w;
    l.out_pix_pitch = m;
    l.out_row_pitch = m * w;
    return l;
  endfunction

  // External address of the DMA load queued last (pending queue).
  function longint last_load_ext();
    ri_dma_op op = new();
    op.from_bits(pending[$]);
    return op.ext_addr;
  endfunction

  // Like queue_layer(), with the weight image passed through corrupt() before it is
  // loaded, and the external addresses of the activation and weight images returned.
  longint act_ext;
  longint wt_ext;
  virtual function void corrupt(ri_layer l, ref byte unsigned img[], input int tiles);
  endfunction

  function ri_layer queue_layer_x(ri_layer l, ri_gen_wmat::sparsity_e sp, bit do_store = 1);
    ri_wmat       w;
    byte unsigned act [];
    byte unsigned img [];
    byte unsigned par [];
    byte unsigned outi[];
    byte unsigned guard[];
    int           tiles;
    int           vbytes;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    ri_gen_params::gen(l.out_c, l.kdim(), par);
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
    corrupt(l, img, tiles);
    load_blob(l.in_base, act);
    act_ext = last_load_ext();
    load_blob(l.wt_base, img);
    wt_ext = last_load_ext();
    load_blob(l.param_base, par);
    load_blob(l.out_base, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    add(l.to_bits());
    if (do_store) store_blob(l.out_base, out_n);
    ri_log::info($sformatf("layer %s sparsity %s", l.sprint(), ri_gen_wmat::name(sp)));
    return l;
  endfunction

  // A scratchpad region of n bytes loaded with random data (queued, not submitted).
  function int spm_region(int n);
    byte unsigned b[];
    int a = spm_alloc(n);
    b = new[n];
    foreach (b[i]) b[i] = 8'($urandom);
    load_blob(a, b);
    return a;
  endfunction

  // A DMA load of n random bytes from a fresh external region to spm address a; returns
  // the external address.
  function longint load_to(int a, int n, int ext_off = 0);
    ri_dma_op     op = new();
    byte unsigned b[];
    longint       ea = ext_alloc(n + ext_off + 64);
    b = new[n + ext_off + 64];
    foreach (b[i]) b[i] = 8'($urandom);
    env.put_ext(ea, b);
    op.dir = 0;
    op.ext_addr = ea + ext_off;
    op.spm_addr = a;
    op.row_bytes = n;
    add_dma(op);
    return ea + ext_off;
  endfunction

  // A DMA store of n bytes from spm address a to a fresh external region (4 KiB
  // aligned plus ext_off); returns the external address.
  function longint store_from(int a, int n, int ext_off = 0);
    ri_dma_op op = new();
    longint   ea = ext_alloc(n + ext_off + 64);
    ea = (ea + 4095) / 4096 * 4096 + ext_off;
    ext_next = (ea + n + 4095) / 4096 * 4096 + 4096;
    op.dir = 1;
    op.ext_addr = ea;
    op.spm_addr = a;
    op.row_bytes = n;
    add_dma(op);
    return ea;
  endfunction
endclass
