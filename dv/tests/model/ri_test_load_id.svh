// ri_test_load_id: the load-ID rule (DMA engine chapter, Load path). Burst n of a load task
// (counted from 0 in row order, and within a row in burst order) goes to LOAD0 when n is
// even and to LOAD1 when it is odd; every task starts with LOAD0: a DMA load command, each
// band load of a band-streaming command, and a load after an aborted one. The test cuts
// every task it queues into bursts itself (at most 16 beats, never across 4 KiB) and gives
// each the rule's ID, then checks both sides against that:
// * the model: its burst log (ld_bst) holds the same bursts, in order, with the rule's
//   IDs, and its expected record of a load with one read error names the rule's ID of the
//   failing burst in info[7:4];
// * the block: every AR of ID LOAD0 or LOAD1 since the batch started is a burst of the
//   model's log with the same ID, every burst of a command that did not abort is issued,
//   and the written records match the model's (status, class, info, address).
// Batch 1: single-row loads of 1 to 7 bursts at any alignment (odd counts among them, so
// that a task ending on LOAD0 is followed by one that must start on LOAD0 again), loads of
// several rows and planes whose rows have 1 to 3 bursts (the count runs on across rows
// and planes), a row across a 4 KiB boundary, SLVERR on one beat of an even burst and of
// an odd burst (records POISONED, RD_BUS), RPOISON on an odd burst (RPOISON), and at
// Vision-inference RPOISON on a lane of a row's first or last beat that holds none of the
// row's bytes (the beat is a load beat with RPOISON: reported, POISONED, RPOISON, with
// the rule's ID of its burst; Sensor-hub has no such lane, its beat is one lane).
// Batch 2: ERR_POLICY.RD_BUS with SLVERR on an odd burst (the load aborts after some of
// its bursts), then loads that must start on LOAD0. Batch 3: a band-streaming layer of
// at least three bands with RPOISON on one lane of a burst of a band load other than the
// first: the first band that loads the row reports it, under the rule's ID of the
// burst's position in that band's own task (each band load starts on LOAD0 again). The
// test fails unless each of these cases occurred (an even and an odd failing burst, an
// abort with bursts issued, loads after it, a later band load's failing burst, ARs of
// both IDs).
class ri_test_load_id extends ri_test_rand;
  typedef struct {
    longint unsigned addr;
    int              len;
    int              n;
    int              id;
  } bst_s;

  // the test's own bursts of each checked DMA load, by ring index
  bst_s want_dma[int][$];
  int   n_ar[2];  // ARs checked per load ID
  int   n_fail_even;  // model records naming a failing even burst (LOAD0)
  int   n_fail_odd;  // and an odd one (LOAD1)
  int   n_abort_issued;  // aborted loads with at least one burst issued
  int   n_after_abort;  // loads after an aborted one with every burst checked
  int   n_band_odd;  // band loads past the first with a failing odd burst
  int   n_outside;  // loads with RPOISON on a lane of a beat outside the row checked

  function new(ri_env e, string n);
    super.new(e, n);
    max_cycles = 3000000;
    // the Vision-inference cases take more descriptors than the default 16 ring slots
    ring_log2 = 6;
  endfunction

  // The rule's ID of burst n of a task.
  static function int rule_id(int n);
    return (n % 2 == 0) ? AXI_ID_LOAD0 : AXI_ID_LOAD1;
  endfunction

  // Cuts nbytes from e0 into bursts (DMA engine chapter, Row walk and burst splitting),
  // numbering them on from n.
  static function void cut(longint unsigned e0, longint nbytes, inout int n, ref bst_s q[$]);
    longint unsigned a = e0 & ~longint'(WBY - 1);
    longint beats = ((e0 % WBY) + nbytes + WBY - 1) / WBY;
    while (beats > 0) begin
      longint k = (beats < 16) ? beats : 16;
      longint to4k = (4096 - (a % 4096)) / WBY;
      if (to4k < k) k = to4k;
      q.push_back('{addr: a, len: int'(k - 1), n: n, id: rule_id(n)});
      n++;
      a += k * WBY;
      beats -= k;
    end
  endfunction

  // Queues a DMA load of planes x rows rows of row_bytes from fresh external memory at
  // offset ext_off to scratchpad address sa (rows and planes apart by a small gap
  // outside, packed inside), and records its bursts under its ring index; returns the
  // ring index.
  function int load_task(int sa, int row_bytes, int rows, int planes, int ext_off);
    ri_dma_op     op = new();
    int           idx = next_idx();
    int           n = 0;
    int           rs = row_bytes + 8 * $urandom_range(9);
    int           ps = rs * rows + 8 * $urandom_range(9);
    byte unsigned b[];
    bst_s         q[$];
    longint       ea = ext_alloc(ps * planes + ext_off + 64) + ext_off;
    b = new[ps * planes];
    foreach (b[i]) b[i] = 8'($urandom);
    env.put_ext(ea, b);
    op.dir              = 0;
    op.ext_addr         = ea;
    op.spm_addr         = sa;
    op.row_bytes        = row_bytes;
    op.rows             = rows;
    op.planes           = planes;
    op.ext_row_stride   = rs;
    op.ext_plane_stride = ps;
    op.spm_row_stride   = row_bytes;
    op.spm_plane_stride = row_bytes * rows;
    add_dma(op);
    for (int p = 0; p < planes; p++)
    for (int r = 0; r < rows; r++) cut(ea + p * ps + r * rs, row_bytes, n, q);
    want_dma[idx] = q;
    ri_log::info($sformatf(
                 "load %0d: %0d planes x %0d rows x %0d bytes from %010h, %0d bursts",
                 idx,
                 planes,
                 rows,
                 row_bytes,
                 ea,
                 want_dma[idx].size()
                 ));
    return idx;
  endfunction

  // A beat address of burst b wholly inside its row (its second beat when it has one:
  // the first may start before the row).
  static function longint unsigned beat_of(bst_s b);
    return b.addr + ((b.len > 0) ? WBY : 0);
  endfunction

  // Model index of the command of ring index idx.
  function int cmd_of(int idx);
    return env.model.exp_cpl[rec_k(idx)].cmd;
  endfunction

  // The model's log entries of command cmd, in order.
  function void model_bursts(int cmd, ref ri_ref_model::ld_bst_s q[$]);
    q.delete();
    foreach (env.model.ld_bst[i])
      if (env.model.ld_bst[i].cmd == cmd) q.push_back(env.model.ld_bst[i]);
  endfunction

  // The model's bursts m against the test's w: the same bursts in order, with the same
  // task index and the rule's ID.
  function void check_model(string what, const ref ri_ref_model::ld_bst_s m[$],
                            input bst_s w[$]);
    if (m.size() != w.size()) begin
      ri_log::error($sformatf("%s: the model has %0d load bursts, the rule's cut %0d", what,
                              m.size(), w.size()));
      return;
    end
    foreach (w[i])
    if (m[i].addr != w[i].addr || m[i].len != w[i].len || m[i].n != w[i].n ||
        m[i].id != w[i].id) begin
      ri_log::error($sformatf({"%s: burst %0d: model %010h len %0d n %0d ID %0d, rule %010h ",
                               "len %0d n %0d ID %0d"}, what, i, m[i].addr, m[i].len, m[i].n,
                              m[i].id, w[i].addr, w[i].len, w[i].n, w[i].id));
      return;
    end
  endfunction

  // Every load AR on the bus from cycle t0 on against the model's log (cleared at the
  // batch's start): a burst of the log with the same address and ID (the first unmatched
  // one of that address); every burst of a command that had not aborted by then is
  // issued. issued: ARs matched per model command.
  function void check_bus(string what, longint t0, ref int issued[int]);
    bit used[int];
    issued.delete();
    foreach (env.mon.ar_log_t[i]) begin
      int id = env.mon.ar_log_id[i];
      int j = -1;
      if (env.mon.ar_log_t[i] < t0 || !(id inside {AXI_ID_LOAD0, AXI_ID_LOAD1})) continue;
      foreach (env.model.ld_bst[k])
      if (!used.exists(k) && env.model.ld_bst[k].addr == env.mon.ar_log_addr[i]) begin
        j = k;
        break;
      end
      if (j < 0) begin
        ri_log::error($sformatf("%s: AR ID %0d at %010h is no load burst of the model", what, id,
                                env.mon.ar_log_addr[i]));
        continue;
      end
      used[j] = 1;
      if (!issued.exists(env.model.ld_bst[j].cmd)) issued[env.model.ld_bst[j].cmd] = 0;
      issued[env.model.ld_bst[j].cmd]++;
      if (id != env.model.ld_bst[j].id)
        ri_log::error($sformatf("%s: AR at %010h (burst %0d of its task) has ID %0d, the rule %0d",
                                what, env.mon.ar_log_addr[i], env.model.ld_bst[j].n, id,
                                env.model.ld_bst[j].id));
      else n_ar[id-AXI_ID_LOAD0]++;
    end
    foreach (env.model.ld_bst[k])
    if (!used.exists(k) && !env.model.ld_bst[k].after_abort)
      ri_log::error($sformatf("%s: load burst %0d at %010h (command %0d) never issued", what,
                              env.model.ld_bst[k].n, env.model.ld_bst[k].addr,
                              env.model.ld_bst[k].cmd));
  endfunction

  // The model's expected record of ring index idx names the rule's ID id of the failing
  // burst in info[7:4], with its detail predicted.
  function void check_rec_id(string what, int idx, int id);
    ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx)];
    if (!e.check_detail || int'(e.rec.err_info[7:4]) != id)
      ri_log::error($sformatf({"%s: the model's record %0d has info %08h (detail predicted ",
                               "%0d), the rule gives ID %0d"}, what, idx, e.rec.err_info,
                              e.check_detail, id));
    else if (id == AXI_ID_LOAD0) n_fail_even++;
    else n_fail_odd++;
  endfunction

  // Starts a checked batch: the model's burst log and the fault map cleared.
  function longint batch_begin();
    clear_faults();
    env.model.ld_bst.delete();
    env.model.ld_log = 1;
    return env.cycle();
  endfunction

  // ---------------------------------------------------------------- batch 1
  task batch_plain();
    int     sa;
    int     idx[$];
    int     ie;  // load with SLVERR on an even burst
    int     io;  // SLVERR on an odd burst
    int     ip;  // RPOISON on an odd burst
    int     i0 = -1;  // RPOISON outside the row in its first beat
    int     i1 = -1;  // and in its last beat
    int     be;
    int     bo;
    int     bp;
    int     issued[int];
    longint t0;
    spm_next = 0;
    sa       = spm_alloc(96 * WBY * 2);
    t0       = batch_begin();
    err_begin();
    // single rows of 1..7 bursts (1, 3, 5 and 7 are odd counts)
    for (int k = 1; k <= 7; k++)
      idx.push_back(load_task(sa, 16 * WBY * (k - 1) + 8 * $urandom_range(2 * WBY / 8, 1), 1, 1,
                              8 * $urandom_range(WBY / 8 - 1)));
    // rows of 1..3 bursts, several rows and planes
    idx.push_back(load_task(sa, 8 * $urandom_range(2 * WBY / 8, 1), 5, 1, $urandom_range(63)));
    idx.push_back(load_task(sa, 16 * WBY + 8 * $urandom_range(2 * WBY / 8, 1), 3, 2,
                            $urandom_range(63)));
    idx.push_back(load_task(sa, 32 * WBY + 8 * $urandom_range(2 * WBY / 8, 1), 2, 2, 0));
    // a row across 4 KiB: the external region starts 3 beats before a boundary
    begin
      longint a0 = ext_alloc(16384);
      ext_next = (a0 + 8191) / 4096 * 4096 - 3 * WBY;
      idx.push_back(load_task(sa, 20 * WBY, 1, 1, 0));
    end
    // SLVERR on an even burst (2 or 4) and on an odd burst (1, 3 or 5), RPOISON on an
    // odd one (1 or 3, the second row's first burst or the first row's second)
    ie = load_task(sa, 80 * WBY, 1, 1, 8 * $urandom_range(WBY / 8 - 1));
    be = 2 * $urandom_range(2, 1);
    env.errs.add_rd(beat_of(want_dma[ie][be]), beat_of(want_dma[ie][be]), AXI_RESP_SLVERR, 0);
    io = load_task(sa, 16 * WBY, 6, 1, 8 * $urandom_range(WBY / 8 - 1));
    bo = 2 * $urandom_range(2) + 1;
    env.errs.add_rd(beat_of(want_dma[io][bo]), beat_of(want_dma[io][bo]), AXI_RESP_SLVERR, 0);
    ip = load_task(sa, 40 * WBY, 2, 1, 0);
    bp = 2 * $urandom_range(1) + 1;
    env.errs.add_rd(beat_of(want_dma[ip][bp]), beat_of(want_dma[ip][bp]) + 7, AXI_RESP_OKAY, 1);
    // RPOISON on a lane outside the row: lane 0 of the first beat of a row that starts at
    // lane 1 (burst 0), the last lane of the last beat of a row that ends in lane 0
    // (burst 1); the beat is reported, no byte of the row takes the poison (Vision-
    // inference only: a Sensor-hub beat is one lane)
    if (WBY > 8) begin
      i0 = load_task(sa, 4 * WBY, 1, 1, 8);
      env.errs.add_rd(want_dma[i0][0].addr, want_dma[i0][0].addr + 7, AXI_RESP_OKAY, 1);
      i1 = load_task(sa, 16 * WBY + 8, 1, 1, 0);
      env.errs.add_rd(want_dma[i1][1].addr + WBY - 8, want_dma[i1][1].addr + WBY - 1,
                      AXI_RESP_OKAY, 1);
    end
    store_blob(sa, 64 * WBY);
    run_batch();
    env.model.ld_log = 0;
    foreach (want_dma[i]) begin
      ri_ref_model::ld_bst_s m[$];
      model_bursts(cmd_of(i), m);
      check_model($sformatf("load %0d", i), m, want_dma[i]);
    end
    check_bus("plain loads", t0, issued);
    check_rec_id("SLVERR on an even burst", ie, rule_id(be));
    check_rec_id("SLVERR on an odd burst", io, rule_id(bo));
    check_rec_id("RPOISON on an odd burst", ip, rule_id(bp));
    check_case("SLVERR on an even burst", ie, CPL_POISONED, ERR_RD_BUS);
    check_case("SLVERR on an odd burst", io, CPL_POISONED, ERR_RD_BUS);
    check_case("RPOISON on an odd burst", ip, CPL_POISONED, ERR_RPOISON);
    if (i0 >= 0) begin
      check_rec_id("RPOISON before the row", i0, AXI_ID_LOAD0);
      check_rec_id("RPOISON after the row", i1, AXI_ID_LOAD1);
      check_case("RPOISON before the row", i0, CPL_POISONED, ERR_RPOISON);
      check_case("RPOISON after the row", i1, CPL_POISONED, ERR_RPOISON);
      n_outside++;
    end
    foreach (idx[i]) check_case($sformatf("load %0d", idx[i]), idx[i], CPL_OK, -1);
    err_end("plain loads");
    want_dma.delete();
    clear_faults();
  endtask

  // ---------------------------------------------------------------- batch 2
  task batch_abort();
    int     sa;
    int     ia;
    int     ba;
    int     nxt[$];
    int     issued[int];
    longint t0;
    spm_next = 0;
    sa       = spm_alloc(16 * WBY * 11);
    set_policy(1 << POL_RD_BUS);
    t0 = batch_begin();
    err_begin();
    ia = load_task(sa, 16 * WBY * 9, 1, 1, 8 * $urandom_range(WBY / 8 - 1));
    ba = 2 * $urandom_range(3, 1) + 1;
    env.errs.add_rd(beat_of(want_dma[ia][ba]), beat_of(want_dma[ia][ba]), AXI_RESP_SLVERR, 0);
    for (int k = 0; k < 3; k++)
      nxt.push_back(load_task(sa, 16 * WBY * $urandom_range(3, 1) + 8 * $urandom_range(WBY / 8),
                              1, 1, 0));
    store_blob(sa, 16 * WBY);
    run_batch();
    env.model.ld_log = 0;
    begin
      ri_ref_model::ld_bst_s m[$];
      model_bursts(cmd_of(ia), m);
      check_model("aborted load", m, want_dma[ia]);
      foreach (nxt[i]) begin
        model_bursts(cmd_of(nxt[i]), m);
        check_model($sformatf("load %0d after the abort", nxt[i]), m, want_dma[nxt[i]]);
      end
    end
    check_bus("abort", t0, issued);
    check_rec_id("policy abort on an odd burst", ia, rule_id(ba));
    check_case("policy abort on an odd burst", ia, CPL_ABORTED, ERR_RD_BUS);
    if (issued.exists(cmd_of(ia)) && issued[cmd_of(ia)] > 0) n_abort_issued++;
    foreach (nxt[i]) begin
      check_case($sformatf("load %0d after the abort", nxt[i]), nxt[i], CPL_OK, -1);
      if (issued.exists(cmd_of(nxt[i])) && issued[cmd_of(nxt[i])] == want_dma[nxt[i]].size())
        n_after_abort++;
    end
    err_end("abort");
    set_policy(0);
    want_dma.delete();
    clear_faults();
  endtask

  // ---------------------------------------------------------------- batch 3
  task batch_band();
    ri_layer               l;
    ri_ref_model::ld_bst_s m[$];
    bst_s                  w[$];
    int                    idx = -1;
    int                    cmd = -1;
    int                    bn = -1;
    int                    eid = -1;
    int                    issued[int];
    longint                t0;
    limits_compute();
    unpin();
    g.fix_mode      = MODE_CONV;
    g.dtype         = DT_INT8;
    g.out_fmt       = 0;
    g.residual      = 0;
    g.fix_act       = 0;
    g.band_kind     = -1;
    g.fix_band_rows = -1;
    g.min_bands     = 3;
    for (int t = 0; t < 50; t++) begin
      void'(g.draw(l));
      if (l.out_h >= 4) break;
    end
    g.make_band(l);
    t0 = batch_begin();
    err_begin();
    l = queue_band(l, ri_gen_wmat::SP_RAND50, ri_gen_params::PWL_SIGMOID);
    // the rule's bursts of every band load, each task numbered from 0
    for (int b = 0; b < l.n_bands(); b++) begin
      int n = 0;
      for (int y = l.band_r0(b); y < l.band_r1(b); y++)
        cut(l.ext_in + longint'(y) * l.in_row_pitch, l.in_w * l.in_pix_pitch, n, w);
    end
    // RPOISON on the second beat (wholly inside its row) of a burst of a band load other
    // than the first; the first band that loads the row reports it first, under the
    // rule's ID of the burst's position in that band's task (eid)
    for (int b = 1; b < l.n_bands() && bn < 0; b++) begin
      int n = 0;
      for (int y = l.band_r0(b); y < l.band_r1(b) && bn < 0; y++) begin
        bst_s            q[$];
        longint unsigned e = l.ext_in + longint'(y) * l.in_row_pitch;
        int              nq0 = n;
        cut(e, l.in_w * l.in_pix_pitch, n, q);
        foreach (q[i])
        if (bn < 0 && q[i].len > 0) begin
          longint unsigned a = q[i].addr + WBY;
          int              b0 = b;
          int              n0 = 0;
          // the first band that loads row y, and the burst's index in its task
          for (int c = 0; c < b; c++) if (y >= l.band_r0(c) && y < l.band_r1(c) && b0 == b) b0 = c;
          for (int y2 = l.band_r0(b0); y2 < y; y2++) begin
            bst_s q2[$];
            cut(l.ext_in + longint'(y2) * l.in_row_pitch, l.in_w * l.in_pix_pitch, n0, q2);
          end
          n0 += i;
          env.errs.add_rd(a, a + 7, AXI_RESP_OKAY, 1);
          ri_log::info($sformatf("RPOISON on lane %010h: burst %0d of band %0d's load, first %s %0d",
                                 a, q[i].n, b, "loaded by band", b0));
          eid = rule_id(n0);
          bn  = b;
        end
      end
    end
    if (bn < 0) ri_log::error("band layer: no burst of two beats in a band load past the first");
    submit();
    wait_done();
    env.model.ld_log = 0;
    foreach (env.model.exp_cpl[k])
    if (env.model.exp_cpl[k].rec.tag == 16'(l.tag)) begin
      cmd = env.model.exp_cpl[k].cmd;
      idx = int'(env.model.exp_cpl[k].rec.desc_index);
    end
    model_bursts(cmd, m);
    check_model("band loads", m, w);
    check_bus("band layer", t0, issued);
    if (bn >= 0 && idx >= 0) begin
      check_rec_id("RPOISON on a later band load", idx, eid);
      check_case("RPOISON on a later band load", idx, CPL_POISONED, ERR_RPOISON);
      n_band_odd++;
    end
    err_end("band layer");
    clear_faults();
  endtask

  virtual task body();
    batch_plain();
    batch_abort();
    batch_band();
    need("ARs on LOAD0 checked", n_ar[0]);
    need("ARs on LOAD1 checked", n_ar[1]);
    need("failing even bursts (model)", n_fail_even);
    need("failing odd bursts (model)", n_fail_odd);
    need("aborted loads with bursts issued", n_abort_issued);
    need("loads after an abort", n_after_abort);
    need("failing bursts of a later band load", n_band_odd);
    if (WBY > 8) need("RPOISON lanes outside the row", n_outside);
    else ri_log::info("RPOISON lanes outside the row: not run (a Sensor-hub beat is one lane)");
  endtask
endclass
