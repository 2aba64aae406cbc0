// ri_test_rand_err: the error steps of the random regression that the reference model
// predicts from the registers and the fault map (write bus errors, ERR_POLICY aborts,
// software abort, response watchdogs with TIMEOUT and HUNG, SECDED injection into the
// scratchpad and the accumulator), with the evidence counters and the batch, tally and
// reset helpers that ri_test_rand shares. The test never computes an outcome: the model
// is handed the stimulus (fault rules, set_policy, set_limits, sw_abort, inject_spm,
// inject_acc) and predicts records, memory, first-error capture (check_log), CE_SPM,
// CE_ACC, IRQ_STATUS and the interrupt lines; what the written records, registers and
// probes show is counted as evidence that each kind really happened. Each step restores
// the policy, limits, bus profile, interrupt enables and fault map it changed.
class ri_test_rand_err extends ri_test_err_base;
  localparam int WDOG = 1000;  // WDOG_RD and WDOG_WR in the watchdog steps
  localparam int HOLD = 2 * WDOG;  // a withheld response: TIMEOUT, not HUNG
  localparam int WDOG_RST = 4096;  // reset values (register chapter)
  localparam int DRAIN_RST = 65536;

  // sub-variants of the error steps, each drawn as the least-used so far
  typedef enum int {
    PV_RD_BUS  = 0,
    PV_RPOISON = 1,
    PV_SPM_UE  = 2,
    PV_ACC_UE  = 3,
    PV_NUM     = 4
  } pol_e;

  typedef enum int {
    WV_LOAD  = 0,  // a load burst withheld: TIMEOUT aborts the load
    WV_STORE = 1,  // a store B withheld: TIMEOUT aborts the store
    WV_FETCH = 2,  // a descriptor fetch withheld: TIMEOUT logged only
    WV_CPL   = 3,  // a record B withheld: TIMEOUT logged only
    WV_NUM   = 4
  } wdog_e;

  int n_resets;
  // evidence from the written records and the bus (what actually happened)
  int ev_sc[3][16];  // written records by status and class
  int ev_ok;  // records OK
  int ev_pois;  // records POISONED
  int ev_abort;  // records ABORTED
  int ev_desc;  // records ABORTED with class DESC
  int ev_rd_bus;  // records with class RD_BUS
  int ev_rpoison;  // records with class RPOISON
  int ev_format;  // records with class FORMAT
  int ev_after_rst;  // records OK after a reset
  // evidence of the error steps of this class
  int ev_rec_b;  // record B errors in the first-error capture (WR_BUS from CP)
  int ev_pol[PV_NUM];  // records ABORTED by a policy bit, per class
  int ev_pol_cont;  // records POISONED by a class whose policy bit was clear
  int ev_swab;  // software aborts that reached the core while the command was busy
  int ev_swab_idle;  // software aborts while idle
  int ev_tmo_log;  // TIMEOUT in the capture with no command aborted (fetch, record)
  int ev_hung;  // HUNG reports with STATUS.FATAL
  int ev_ce_spm;  // corrected scratchpad words counted (CE_SPM as read)
  int ev_ce_acc;  // corrected accumulator words counted (CE_ACC as read)
  int ev_irq_ce;  // rises of o_irq_ce
  // stimulus tallies of the error steps
  int n_pol[];
  int n_wdog[];
  int n_hung[];  // 0: load burst held, 1: descriptor fetch held
  int n_wr_resp[];  // store B error: 0 SLVERR, 1 DECERR

  function new(ri_env e, string n);
    super.new(e, n);
    n_pol     = new[PV_NUM];
    n_wdog    = new[WV_NUM];
    n_hung    = new[2];
    n_wr_resp = new[2];
  endfunction

  // Index of a least-used value of cnt (ties broken at random).
  static function int least(const ref int cnt[], input int n);
    int best = -1;
    int nb = 0;
    for (int i = 0; i < n; i++) begin
      if (best < 0 || cnt[i] < cnt[best]) begin
        best = i;
        nb   = 1;
      end else if (cnt[i] == cnt[best]) begin
        nb++;
        if ($urandom_range(nb - 1) == 0) best = i;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------- evidence
  // Counts the written records of the model's records from k0 on.
  function void tally_recs(int k0, output int n_abort_desc, output int n_cls[16]);
    n_abort_desc = 0;
    foreach (n_cls[i]) n_cls[i] = 0;
    env.sb.collect_records();
    for (int k = k0; k < env.model.exp_cpl.size(); k++) begin
      cpl_rec_t r;
      if (!written_rec(env.model.exp_cpl[k].cmd, r)) continue;
      if (r.status == CPL_OK && n_resets > 0) ev_after_rst++;
      case (r.status)
        CPL_OK:       ev_ok++;
        CPL_POISONED: ev_pois++;
        default:      ev_abort++;
      endcase
      if (r.status <= CPL_ABORTED) ev_sc[r.status][r.err_class[3:0]]++;
      n_cls[r.err_class[3:0]]++;
      if (r.status == CPL_ABORTED && r.err_class == ERR_DESC) n_abort_desc++;
    end
  endfunction

  function void tally_step(int k0);
    int nd;
    int nc [16];
    tally_recs(k0, nd, nc);
    ev_desc += nd;
    ev_rd_bus += nc[ERR_RD_BUS];
    ev_rpoison += nc[ERR_RPOISON];
    ev_format += nc[ERR_FORMAT];
  endfunction

  // Runs the pending batch to its last record and counts what its records show.
  task run_batch();
    int k0 = env.model.exp_cpl.size();
    submit();
    wait_done();
    tally_step(k0);
  endtask

  // The record of ring index idx as written: status and class, or 0 when not written.
  function bit rec_is(int idx, int status, int cls);
    cpl_rec_t r;
    if (!written_rec(env.model.exp_cpl[rec_k(idx)].cmd, r)) return 0;
    return int'(r.status) == status && int'(r.err_class) == cls;
  endfunction

  // ERR_FIRST0 as read: valid, class and source.
  task first_is(int cls, int src, output bit yes);
    bit [31:0] f0;
    rd(REG_ERR_FIRST0, f0);
    yes = f0[0] && int'(f0[11:8]) == cls && int'(f0[15:12]) == src;
  endtask

  // ---------------------------------------------------------------- error-step helpers
  // Fault map cleared with the model's per-rule burst counts (a rule added after the
  // clear starts its count at zero in the model as in the agent).
  function void clear_faults();
    env.errs.clear();
    env.model.bus.mseen.delete();
  endfunction

  // Start of an error sub-batch: capture cleared, IRQ_STATUS CMD_ERR and CE cleared in
  // the block and in the model, so the capture and IRQ_STATUS read afterwards show this
  // batch alone.
  task err_begin();
    clear_first();
    env.apb.wr(REG_IRQ_STATUS, 32'((1 << IRQ_CMD_ERR) | (1 << IRQ_CE)));
    env.model.elog.ev_cmd_err = 0;
    env.model.elog.ev_ce      = 0;
  endtask

  // End of an error sub-batch: capture and IRQ_STATUS (DONE, CE, FATAL, CMD_ERR) against
  // the model.
  task err_end(string what);
    bit [31:0] v;
    bit [ 3:0] e;
    check_log(what);
    rd(REG_IRQ_STATUS, v);
    e = env.model.exp_irq_status();
    if (v[3:0] != e)
      ri_log::error($sformatf("%s: IRQ_STATUS %08h, model expects %01h", what, v, e));
  endtask

  // Core and APB resets (one APB access during the core reset must end with PSLVERR),
  // the model restarted from the memory as the bus left it, the rings programmed again
  // from index 0 at fresh addresses.
  task do_reset();
    bit [31:0] v;
    bit        slverr;
    n_resets++;
    env.axi_vif.rst_n <= 1'b0;
    repeat (5) @(posedge env.axi_vif.clk);
    env.apb.read(REG_ID, v, slverr);
    if (!slverr) ri_log::error("APB read during core reset completed without PSLVERR");
    repeat (20) @(posedge env.axi_vif.clk);
    env.apb_vif.presetn <= 1'b0;
    repeat (8) @(posedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
    @(posedge env.axi_vif.clk);
    env.axi_vif.rst_n <= 1'b1;
    repeat (10) @(posedge env.axi_vif.clk);
    env.model.block_reset(env.mem);
    env.sb.epoch        = env.mon.epoch;
    env.sb.expect_fatal = 0;
    env.irqm.clear();
    clear_faults();
    policy   = 0;
    prod     = 0;
    spm_next = 0;
    ring_base += 4096;
    cpl_base += 4096;
    init_regs();
    env.apb.rd(REG_RING_CONS, v);
    if (v[15:0] != 0) ri_log::error($sformatf("RING_CONS %0d after reset", v[15:0]));
  endtask

  // ---------------------------------------------------------------- write bus errors
  // Write SLVERR/DECERR (errors chapter, Bus errors): (1) a store whose n-th burst's B
  // answers SLVERR or DECERR (the least-used), at any external alignment, between two
  // good stores; (2) a completion record whose B answers SLVERR or DECERR, logged only,
  // then the next command. Records, memory and capture from the model.
  task step_wrerr();
    int           nb = 16 * WBY;
    int           n = nb * $urandom_range(5, 2) + 8 * $urandom_range(WBY / 8);
    int           ra;
    int           idx;
    int           ri;
    bit           yes;
    longint       ea;
    longint       ca;
    bit     [1:0] resp;
    string        what;
    clear_faults();
    spm_next = 0;
    // the region covers the stores of both parts (the record-B part reads 1024 bytes)
    ra       = spm_region((n + 64 > 1024) ? n + 64 : 1024);
    run_batch();
    // ---- 1. store B error
    ri = least(n_wr_resp, 2);
    n_wr_resp[ri]++;
    resp = ri ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    err_begin();
    void'(store_from(ra + 64, n - 64));
    ea = store_from(ra, n, 8 * $urandom_range(7));
    void'(env.errs.add_wr_rule(
        AXI_ID_STORE, ea & ~longint'(WBY - 1), ea + n - 1, $urandom_range(n / nb - 1), resp, 0
    ));
    void'(store_from(ra, n, 8 * $urandom_range(7)));
    what = $sformatf("store B %s", ri ? "DECERR" : "SLVERR");
    run_batch();
    ri_log::info($sformatf("%s: store at %010h, %0d bytes", what, ea, n));
    err_end(what);
    clear_faults();
    // ---- 2. completion-record B error: logged only
    err_begin();
    idx  = next_idx();
    ca   = slot(idx);
    resp = $urandom_range(1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    void'(env.errs.add_wr_rule(AXI_ID_CPL, ca, ca + 31, 0, resp, 0));
    void'(store_from(ra, 512));
    void'(store_from(ra + 512, 512));
    run_batch();
    err_end("record B error");
    first_is(ERR_WR_BUS, SRC_CP, yes);
    if (yes) ev_rec_b++;
    clear_faults();
  endtask

  // ---------------------------------------------------------------- policy aborts
  // ERR_POLICY (errors chapter, Data errors): the least-used of RD_BUS, RPOISON, SPM_UE
  // and ACC_UE has its bit set alone; a data error of that class aborts its command
  // (record ABORTED), an error of a class whose bit is clear poisons and continues
  // (record POISONED), and the next command runs. The model predicts both from the
  // policy; the aborted command's outputs are undefined.
  task step_policy();
    pol_e   pc = pol_e'(least(n_pol, PV_NUM));
    int     n = (WBY == 32) ? 2048 : 1024;
    int     a;
    int     b;
    int     idx;
    int     idx_c;
    longint ea;
    longint pa;
    string  what;
    n_pol[pc]++;
    clear_faults();
    spm_next = 0;
    what     = {"policy ", pname(pc)};
    case (pc)
      PV_RD_BUS, PV_RPOISON: begin
        // load a: the policy class on one beat (aborts); load b: the other class (its
        // bit clear: poisons); a store of b carries the poison out
        a = spm_alloc(n);
        b = spm_alloc(n);
        set_policy(1 << ((pc == PV_RD_BUS) ? POL_RD_BUS : POL_RPOISON));
        err_begin();
        idx = next_idx();
        ea  = load_to(a, n, $urandom_range(63));
        pa  = mid_beat(ea, n);
        if (pc == PV_RD_BUS)
          env.errs.add_rd(pa, pa + $urandom_range(WBY - 1), $urandom_range(1
                          ) ? AXI_RESP_DECERR : AXI_RESP_SLVERR, 0);
        else begin
          pa += 8 * $urandom_range(WBY / 8 - 1);
          env.errs.add_rd(pa, pa + 7, AXI_RESP_OKAY, 1);
        end
        idx_c = next_idx();
        ea    = load_to(b, n, $urandom_range(63));
        pa    = mid_beat(ea, n);
        if (pc == PV_RD_BUS) env.errs.add_rd(pa + 8, pa + 15, AXI_RESP_OKAY, 1);
        else env.errs.add_rd(pa, pa, AXI_RESP_SLVERR, 0);
        store_blob(b, n);
      end
      PV_SPM_UE: begin
        // a word with two codeword bits flipped read by a store (aborts); RPOISON on a
        // load (poisons)
        int area;
        area = spm_region(4 * WBY);
        run_batch();
        plant(area + WBY, inj_mask(2, 73));
        set_policy(1 << POL_SPM_UE);
        err_begin();
        b   = spm_alloc(n);
        idx = next_idx();
        void'(store_from(area, 3 * WBY));
        idx_c = next_idx();
        ea    = load_to(b, n);
        pa    = mid_beat(ea, n);
        env.errs.add_rd(pa, pa + 7, AXI_RESP_OKAY, 1);
        store_blob(b, n);
        // the planted word rewritten whole afterwards
        void'(load_to(area, 4 * WBY));
      end
      default: begin
        // an accumulator word with two bits flipped (aborts); RPOISON on a load
        // (poisons)
        ri_layer                 l;
        bit      [DESC_BITS-1:0] cmp;
        bit      [         72:0] m;
        m   = inj_mask(2, 40);
        l   = (WBY == 32) ? conv1x1(4, 4, 4, 4) : conv1x1(2, 2, 4, 4);
        l   = queue_layer_x(l, ri_gen_wmat::SP_SINGLE, 0);
        cmp = pending.pop_back();
        void'(pending_irq.pop_back());
        run_batch();
        set_policy(1 << POL_ACC_UE);
        err_begin();
        b = spm_alloc(n);
        arm(INJ_TGT_ACC, m);
        env.model.inject_acc(m[39:0]);
        idx = next_idx();
        add(cmp);
        idx_c = next_idx();
        ea    = load_to(b, n);
        pa    = mid_beat(ea, n);
        env.errs.add_rd(pa, pa + 7, AXI_RESP_OKAY, 1);
        store_blob(b, n);
      end
    endcase
    run_batch();
    if (pc == PV_ACC_UE) check_applied(what);
    err_end(what);
    if (rec_is(idx, CPL_ABORTED, pclass(pc))) ev_pol[pc]++;
    if (rec_is(idx_c, CPL_POISONED, (pc == PV_RPOISON) ? ERR_RD_BUS : ERR_RPOISON)) ev_pol_cont++;
    set_policy(0);
    clear_faults();
  endtask

  static function string pname(pol_e p);
    case (p)
      PV_RD_BUS:  return "RD_BUS";
      PV_RPOISON: return "RPOISON";
      PV_SPM_UE:  return "SPM_UE";
      default:    return "ACC_UE";
    endcase
  endfunction

  // Error class of a policy variant.
  static function int pclass(pol_e p);
    case (p)
      PV_RD_BUS:  return ERR_RD_BUS;
      PV_RPOISON: return ERR_RPOISON;
      PV_SPM_UE:  return ERR_SPM_UE;
      default:    return ERR_ACC_UE;
    endcase
  endfunction

  static function string wd_name(wdog_e w);
    case (w)
      WV_LOAD:  return "load";
      WV_STORE: return "store";
      WV_FETCH: return "fetch";
      default:  return "record";
    endcase
  endfunction

  // Address of a beat wholly inside the n bytes loaded from ea (neither the first nor
  // the last beat).
  static function longint mid_beat(longint ea, int n);
    return (ea & ~longint'(WBY - 1)) + WBY * $urandom_range(n / WBY - 2, 1);
  endfunction

  // A codeword mask with nb distinct bits among the low w (scratchpad: data 0..63,
  // poison 64, check 65..72; accumulator: data 0..31, poison 32, check 33..39).
  static function bit [72:0] inj_mask(int nb, int w);
    bit [72:0] m = '0;
    while ($countones(m) < nb) m[$urandom_range(w-1)] = 1'b1;
    return m;
  endfunction

  // ---------------------------------------------------------------- software abort
  // CTRL.SW_ABORT once the command with the tag executes (after a random 0..7 APB
  // cycles); the probe must show the pulse in the core while the command was busy.
  task abort_at(int tag, string what);
    longint t0;
    wait_exec(tag);
    repeat ($urandom_range(7)) @(posedge env.apb_vif.pclk);
    t0 = env.cycle();
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    repeat (20) @(posedge env.axi_vif.clk);
    if (env.prb.sw_abort_t.size() == 0 || env.prb.sw_abort_t[$] < t0)
      ri_log::error({what, ": no software-abort pulse seen in the core"});
    else if (env.prb.busy_fall_t.size() != 0 && env.prb.busy_fall_t[$] >= t0 &&
             env.prb.busy_fall_t[$] < env.prb.sw_abort_t[$])
      ri_log::error({what, ": the command finished before the abort reached the core"});
    else ev_swab++;
  endtask

  // Software abort (errors chapter, Software abort): (1) a dense 1x1 convolution aborted
  // while it executes, a store of another region behind it; (2) a DMA load aborted under
  // a slow bus (restored afterwards), a store behind it; (3) SW_ABORT while idle, then a
  // store. The model is told which command aborts (sw_abort) and predicts the records,
  // the capture and the undefined outputs; STATUS after the idle abort against the
  // model's state.
  task step_swabort();
    ri_layer                 l = (WBY == 32) ? conv1x1(8, 16, 64, 64) : conv1x1(8, 8, 32, 16);
    bit      [DESC_BITS-1:0] cmp;
    int                      cidx;
    int                      didx;
    int                      rr;
    int                      n = (WBY == 32) ? 32768 : 8192;
    int                      lat0 = env.acfg.rd_lat_min;
    int                      lat1 = env.acfg.rd_lat_max;
    int                      gap = env.acfg.r_gap_pct;
    bit      [         31:0] v;
    clear_faults();
    // ---- 1. compute
    spm_next = 0;
    l        = queue_layer_x(l, ri_gen_wmat::SP_DENSE, 0);
    cmp      = pending.pop_back();
    void'(pending_irq.pop_back());
    rr = spm_region(1024);
    run_batch();
    err_begin();
    cidx = next_idx();
    add(cmp);
    void'(store_from(rr, 1024));
    env.model.sw_abort(cidx);
    submit();
    abort_at(l.tag, "abort during compute");
    wait_done();
    tally_step(env.model.exp_cpl.size() - 2);
    err_end("abort during compute");
    // ---- 2. DMA under a slow bus
    env.acfg.rd_lat_min = 150;
    env.acfg.rd_lat_max = 200;
    env.acfg.r_gap_pct  = 30;
    err_begin();
    didx = next_idx();
    void'(load_to(spm_alloc(n), n, $urandom_range(63)));
    void'(store_from(rr, 1024, 8 * $urandom_range(7)));
    env.model.sw_abort(didx);
    submit();
    abort_at(tag_next - 2, "abort during DMA");
    wait_done();
    tally_step(env.model.exp_cpl.size() - 2);
    env.acfg.rd_lat_min = lat0;
    env.acfg.rd_lat_max = lat1;
    env.acfg.r_gap_pct  = gap;
    err_end("abort during DMA");
    // ---- 3. idle: ignored
    err_begin();
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    repeat (200) @(posedge env.axi_vif.clk);
    rd(REG_STATUS, v);
    if (v[0] || v[1] != env.model.stopped || v[2] != env.model.fatal)
      ri_log::error($sformatf(
                    "idle software abort: STATUS %08h, model stopped %0d fatal %0d",
                    v,
                    env.model.stopped,
                    env.model.fatal
                    ));
    err_end("idle software abort");
    if (!v[0]) ev_swab_idle++;
    void'(store_from(rr, 1024));
    run_batch();
  endtask

  // ---------------------------------------------------------------- watchdogs
  // The run's bus profile with latencies of at most 120 cycles and R and B gaps of at
  // most 20 %, so no response but the withheld one comes near WDOG (saved in bus0 and
  // restored by bus_restore).
  int bus0[6];
  function void bus_watchdog();
    bus0 = '{
        env.acfg.rd_lat_min,
        env.acfg.rd_lat_max,
        env.acfg.wr_lat_min,
        env.acfg.wr_lat_max,
        env.acfg.r_gap_pct,
        env.acfg.b_gap_pct
    };
    if (env.acfg.rd_lat_max > 120) env.acfg.rd_lat_max = 120;
    if (env.acfg.rd_lat_min > env.acfg.rd_lat_max) env.acfg.rd_lat_min = env.acfg.rd_lat_max;
    if (env.acfg.wr_lat_max > 120) env.acfg.wr_lat_max = 120;
    if (env.acfg.wr_lat_min > env.acfg.wr_lat_max) env.acfg.wr_lat_min = env.acfg.wr_lat_max;
    if (env.acfg.r_gap_pct > 20) env.acfg.r_gap_pct = 20;
    if (env.acfg.b_gap_pct > 20) env.acfg.b_gap_pct = 20;
  endfunction

  function void bus_restore();
    env.acfg.rd_lat_min = bus0[0];
    env.acfg.rd_lat_max = bus0[1];
    env.acfg.wr_lat_min = bus0[2];
    env.acfg.wr_lat_max = bus0[3];
    env.acfg.r_gap_pct  = bus0[4];
    env.acfg.b_gap_pct  = bus0[5];
  endfunction

  task hold_one(wdog_e wv, int ra, int rb, int n);
    int     nth = $urandom_range(n / (16 * WBY) - 1);  // a burst of the load or store
    int     idx;
    int     ru;
    longint ea;
    longint da;
    idx = next_idx();
    case (wv)
      WV_LOAD: begin
        ea = load_to(rb, n, $urandom_range(63));
        ru = env.errs.add_rd_rule(-1, ea & ~longint'(WBY - 1), ea + n, nth, ri_err_map::BEAT_ALL,
                                  2'b00, '0, HOLD);
        void'(store_from(ra, n));
      end
      WV_STORE: begin
        ea = store_from(ra, n);
        ru = env.errs.add_wr_rule(AXI_ID_STORE, ea, ea + n - 1, nth, 2'b00, HOLD);
        void'(store_from(ra, n));
      end
      WV_FETCH: begin
        da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
        ru = env.errs.add_rd_rule(AXI_ID_FETCH, da, da, 0, ri_err_map::BEAT_ALL, 2'b00, '0, HOLD);
        void'(store_from(ra, n));
      end
      default: begin
        ru = env.errs.add_wr_rule(AXI_ID_CPL, slot(idx), slot(idx), 0, 2'b00, HOLD);
        void'(store_from(ra, 1024));
        void'(store_from(ra + 1024, 1024));
      end
    endcase
    run_batch();
    if (env.errs.rules[ru].fired != 1)
      ri_log::error($sformatf("watchdog %0d: the withheld response was never requested", wv));
  endtask

  // Response watchdogs (errors chapter, Timeouts): WDOG_RD = WDOG_WR = WDOG; one response
  // withheld HOLD: a load burst or a store B (the least-used; the command aborts with
  // TIMEOUT), then a descriptor fetch or a record B (the least-used; TIMEOUT logged, the
  // command completes). The model has the limits (set_limits) and the hold rules.
  task step_wdog();
    int    n = (WBY == 32) ? 8192 : 2048;
    int    ra;
    int    rb;
    wdog_e wv;
    bit    yes;
    clear_faults();
    spm_next = 0;
    ra       = spm_region(n);
    rb       = spm_alloc(n);
    run_batch();
    bus_watchdog();
    set_limits(WDOG, WDOG, DRAIN_RST);
    for (int s = 0; s < 2; s++) begin
      int    c    [];
      string what;
      c    = new[2];
      c[0] = n_wdog[2*s];
      c[1] = n_wdog[2*s+1];
      wv   = wdog_e'(2 * s + least(c, 2));
      n_wdog[wv]++;
      what = {"watchdog ", wd_name(wv)};
      err_begin();
      hold_one(wv, ra, rb, n);
      err_end(what);
      first_is(ERR_TIMEOUT, SRC_AXI, yes);
      if (yes && s == 1) ev_tmo_log++;
      clear_faults();
    end
    set_limits(WDOG_RST, WDOG_RST, DRAIN_RST);
    bus_restore();
  endtask

  // HUNG (errors chapter, Timeouts and the abort drain): DRAIN_LIMIT = WDOG and a
  // load burst or a descriptor fetch withheld for good (the least-used): TIMEOUT, then
  // HUNG, fatal. STATUS.FATAL, IRQ_STATUS, o_irq_fatal, RING_CONS and the capture against
  // the model; the response is released (the block keeps accepting it), everything so
  // far is judged, and the block is reset.
  task step_hung();
    int            n = (WBY == 32) ? 8192 : 2048;
    int            ra;
    int            rb;
    int            hv = least(n_hung, 2);
    int            nth = $urandom_range(n / (16 * WBY) - 1);
    longint        ea;
    bit     [31:0] v;
    string         what = hv ? "hung fetch" : "hung load";
    n_hung[hv]++;
    clear_faults();
    spm_next = 0;
    ra       = spm_region(n);
    rb       = spm_alloc(n);
    run_batch();
    bus_watchdog();
    set_limits(WDOG, WDOG, WDOG);
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    err_begin();
    if (hv) begin
      longint da;
      void'(store_from(ra, n));
      da = ring_base + 64 * (next_idx() & ((1 << ring_log2) - 1));
      void'(env.errs.add_rd_rule(
          AXI_ID_FETCH, da, da, 0, ri_err_map::BEAT_ALL, 2'b00, '0, ri_err_map::HOLD_FOREVER
      ));
      void'(store_from(rb, n));
    end else begin
      ea = load_to(rb, n);
      void'(env.errs.add_rd_rule(
          -1,
          ea & ~longint'(WBY - 1),
          ea + n,
          nth,
          ri_err_map::BEAT_ALL,
          2'b00,
          '0,
          ri_err_map::HOLD_FOREVER
      ));
      void'(store_from(ra, n));
    end
    submit();
    if (!env.model.fatal) ri_log::error({what, ": the model predicts no fatal error"});
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (v[2] != env.model.fatal)
      ri_log::error($sformatf("%s: STATUS %08h, model fatal %0d", what, v, env.model.fatal));
    repeat (500) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(env.model.cons))
      ri_log::error($sformatf("%s: RING_CONS %0d, model %0d", what, v[15:0], env.model.cons));
    if (env.irqm.level(2) != env.model.elog.ev_fatal)
      ri_log::error(
          $sformatf(
          "%s: o_irq_fatal %0d, model %0d", what, env.irqm.level(2), env.model.elog.ev_fatal));
    err_end(what);
    begin
      ri_probe_mon::err_s h[$];
      rd(REG_STATUS, v);
      env.prb.find_errs(ERR_HUNG, t_doorbell, h);
      if (h.size() != 0 && v[2]) ev_hung++;
    end
    env.errs.release_all();
    repeat (500) @(posedge env.axi_vif.clk);
    bus_restore();
    env.sb.check_all();
    do_reset();
  endtask

  // ---------------------------------------------------------------- SECDED
  // Corrected errors counted, CE_SPM/CE_ACC as read against the model's counters.
  task ce_regs(string what);
    bit [31:0] v;
    rd(REG_CE_SPM, v);
    if (longint'(v) != env.model.ce_spm)
      ri_log::error($sformatf("%s: CE_SPM %0d, model %0d", what, v, env.model.ce_spm));
    ev_ce_spm += int'(v);
    rd(REG_CE_ACC, v);
    if (longint'(v) != env.model.ce_acc)
      ri_log::error($sformatf("%s: CE_ACC %0d, model %0d", what, v, env.model.ce_acc));
    ev_ce_acc += int'(v);
    repeat (10) @(posedge env.axi_vif.clk);
    if (env.irqm.level(1) != env.model.elog.ev_ce)
      ri_log::error(
          $sformatf(
          "%s: o_irq_ce %0d, model IRQ_STATUS.CE %0d", what, env.irqm.level(1), env.model.elog.ev_ce
          ));
  endtask

  // ERR_CLEAR.CE, IRQ_STATUS.CE, in the block and the model.
  task ce_clear();
    env.apb.wr(REG_ERR_CLEAR, 32'h2);
    env.apb.wr(REG_IRQ_STATUS, 32'(1 << IRQ_CE));
    env.model.clear_ce();
    env.model.elog.ev_ce = 0;
  endtask

  // SECDED injection (scratchpad and accumulator chapters; errors chapter, Corrected
  // errors and Error injection) with IRQ_ENABLE.CE and CE_THRESH 1 or 2: CE_THRESH
  // scratchpad words with one random codeword bit flipped and one with two, read by one
  // store (corrected and counted, reaching the threshold; uncorrectable: SPM_UE, the lane
  // poisoned); a 1x1 convolution
  // whose accumulator word 0 gets one random flipped bit, then the same command with two
  // (ACC_UE, that output poisoned), each stored. Records, memory, capture, CE_SPM,
  // CE_ACC, IRQ_STATUS.CE and o_irq_ce against the model; the CE interrupt is disabled
  // again at the end and its rises, counted, are not left to the end-of-run check.
  task step_secded();
    int                      area;
    int                      th = $urandom_range(2, 1);
    ri_layer                 l = (WBY == 32) ? conv1x1(4, 4, 4, 4) : conv1x1(2, 2, 4, 4);
    bit      [DESC_BITS-1:0] cmp;
    int                      nr0 = env.irqm.rise[1].size();
    clear_faults();
    spm_next = 0;
    area     = spm_region(8 * WBY);
    l        = queue_layer_x(l, ri_gen_wmat::SP_SINGLE, 0);
    cmp      = pending.pop_back();
    void'(pending_irq.pop_back());
    run_batch();
    env.apb.wr(REG_CE_THRESH, 32'(th));
    env.model.set_ce_thresh(th);
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_CE)));
    ce_clear();
    // ---- scratchpad: one word corrected, one uncorrectable, one store reads both
    err_begin();
    ri_log::info($sformatf("SECDED: CE_THRESH %0d", th));
    for (int i = 1; i <= th; i++) plant(area + i * WBY, inj_mask(1, 73));
    plant(area + 3 * WBY, inj_mask(2, 73));
    void'(store_from(area, 5 * WBY, 8 * $urandom_range(7)));
    run_batch();
    err_end("scratchpad SECDED");
    ce_regs("scratchpad SECDED");
    // the injected words rewritten whole
    void'(load_to(area, 8 * WBY));
    run_batch();
    ce_clear();
    // ---- accumulator: one bit, then two
    for (int dbl = 0; dbl < 2; dbl++) begin
      bit    [72:0] m;
      string        what;
      m    = inj_mask(dbl + 1, 40);
      what = dbl ? "accumulator double bit" : "accumulator single bit";
      err_begin();
      arm(INJ_TGT_ACC, m);
      env.model.inject_acc(m[39:0]);
      add(cmp);
      void'(store_from(l.out_base, l.out_h * l.out_row_pitch));
      run_batch();
      check_applied(what);
      err_end(what);
      ce_regs(what);
      ce_clear();
    end
    env.apb.wr(REG_IRQ_ENABLE, 32'(1 << IRQ_DONE));
    env.apb.wr(REG_CE_THRESH, 32'h1);
    env.model.set_ce_thresh(1);
    ev_irq_ce += env.irqm.rise[1].size() - nr0;
    // the rises seen here were checked against the model above
    while (env.irqm.rise[1].size() > nr0) void'(env.irqm.rise[1].pop_back());
  endtask
endclass
