// ri_test_apb_rst_both (apb_rst_both_v/_s): the core reset and the APB reset asserted at
// random moments, alone or overlapping by random amounts, released in random order, under
// APB register traffic, at core clocks faster and slower than the APB clock.
// Rules: integration guide, Clocks and resets, Reset, and RAS and registers chapter, Reset
// and the core-in-reset rule: either reset may be asserted alone or both together, at any
// moment, and released in any order; no transfer hangs; a transfer that starts during a
// core reset, or whose core side goes into reset while it waits, completes with PSLVERR
// and PRDATA zero (the core reset reaches the APB side synchronized, so one that starts
// up to two core cycles and five APB edges after the release may too); an APB reset
// keeps the register values, a core reset clears the register file; no access cut by a
// reset answers a later transfer; a write cut by a reset took effect before it or not at
// all. Registers chapter: offsets, stored bits (reserved bits read zero), reset
// values, ID 0x52490100, PSLVERR only for the listed errors and a core domain in reset.
// Input: +ROUNDS=n rounds (150 without). Round i runs the core clock at half_ps[i % 5] (core
// about 4x and 1.4x faster, 1x, 3x and 5x slower than the APB clock, which keeps the
// bench's rate). APB traffic runs throughout: reads of ID, writes of random words to
// RING_BASE_LO, CPL_BASE_LO, SCRUB_INTV, CE_THRESH and STARVE_LIMIT and reads of them,
// 1 to 3 APB cycles apart. Reset pulses are drawn to the picosecond, 0.2 to 50 APB
// cycles wide: in about half the rounds a lead pulse of one reset alone, then 0 to 8 APB
// cycles plus 4 core cycles later a main pair: both resets within 1.5 APB cycles of each
// other, the second 0 to 40 APB cycles after the first (overlapping or not), one after
// the other without overlap, or one alone.
// Expected: a model keeps the set of values each register may hold: a core reset request
// makes it the reset value; a write that completes without PSLVERR and meets no core
// reset makes it the written value (stored bits only); a write cut by an APB reset adds
// its value; a write with PSLVERR, or one that meets a core reset, leaves nothing. Every
// transfer completes (the APB agent's wait limit, the round's wait for the traffic and
// the design's a_apb_no_hang); one without PSLVERR returns ID 0x52490100 or a value of
// the register's set (then the only one); PSLVERR comes only to a transfer that meets a
// core reset (to two core cycles and six APB edges after its release), with PRDATA zero,
// never to one that starts later, and never a completion without PSLVERR to one that
// starts while the core reset is low. Two core cycles and 10 to 40 APB cycles after each
// round every register is read twice, and ID once, each without PSLVERR and with its
// value.
// Race check: the top's link-reset probes give the APB-side link state at the APB edge
// where the two link-reset triggers are first low together in a round; the test fails
// unless that state was each of UP, ENTER, HOLD and LEAVE in at least one round, and
// LEAVE still waiting for the core side's echo (the race in which an echo of an earlier
// code may still be on its way) in at least one, and unless there were rounds releasing the core reset first, the APB reset first, and
// with no overlap of the two, resets of each domain asserted during a transfer, cut
// writes, and transfers completed with PSLVERR.
class ri_test_apb_rst_both extends ri_test_apb_base;
  localparam int NREG = 5;
  localparam int NID = NREG;  // register index of ID in the traffic
  localparam int NRATIO = 5;
  localparam int NSTATE = 4;
  // PSLVERR may still come after a core reset request rises: the core domain's reset is
  // released two core edges later, the APB side sees that four to five APB edges later,
  // and the agent starts a transfer one APB edge after it is called
  localparam int PSLVERR_EDGES = 6;
  localparam int PSLVERR_CORE = 2;
  localparam int HANG_CYCLES = 4000;  // APB cycles the round waits for its traffic

  typedef struct {
    longint st;  // start, ps from the round start
    longint w;  // width, ps
    bit     core;  // 1: the core reset, 0: the APB reset
  } pulse_t;

  typedef struct {
    longint a;  // core reset request fell (ps)
    longint b;  // it rose (ps), -1 while low
  } episode_t;

  int           rounds = 150;
  int unsigned  half_ps     [NRATIO] = '{1250, 3517, 5072, 15142, 25212};
  string        st_name     [NSTATE] = '{"LNK_UP", "LNK_ENTER", "LNK_HOLD", "LNK_LEAVE"};
  // registers under traffic: registers chapter, offsets, stored bits, reset values
  bit    [11:0] ofs         [NREG] = '{REG_RING_BASE_LO, REG_CPL_BASE_LO, REG_SCRUB_INTV,
                                       REG_CE_THRESH, REG_STARVE_LIMIT};
  bit    [31:0] msk         [NREG] = '{32'hFFFF_FFC0, 32'hFFFF_FFE0, 32'h00FF_FFFF,
                                       32'h0000_FFFF, 32'h0000_00FF};
  bit    [31:0] rst         [NREG] = '{32'h0, 32'h0, 32'h400, 32'h1, 32'h10};
  bit    [31:0] allowed     [NREG] [$];
  bit           cut_open    [NREG];  // a cut write's value is in the set, undecided
  bit    [31:0] cut_val     [NREG];

  longint       t_apb;
  longint       t_edge;  // an APB clock edge
  int           round;
  episode_t     eps         [$];
  bit           tr_stop;
  bit           tr_done;

  // counts
  int           n_state     [NSTATE];
  int           n_state_rat [NRATIO] [NSTATE];
  int           n_no_both;  // rounds whose triggers were never low together
  int           n_leave_wait;  // of them first low together in LEAVE before its echo
  int           n_both_nopin;  // triggers low together, requests never
  int           n_rel_core;  // requests overlapping, core reset released first
  int           n_rel_apb;
  int           n_zero;  // requests never low together
  int           n_single;  // one reset alone in the whole round
  int           n_ovl       [4];  // overlap of the requests: <1, 1-10, 10-30, >=30 APB cycles
  int           n_in_xfer   [2];  // falls during a transfer: APB, core
  int           n_falls     [2];
  int           n_xfer;
  int           n_ok;
  int           n_slverr;
  int           n_cut;
  int           n_cut_wr;
  int           n_unstarted;
  int           n_cut_new;
  int           n_cut_old;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("ROUNDS=%d", rounds));
    // core cycles: a round takes at most about 1,000 at the fastest core clock
    max_cycles = 4000 * longint'(rounds) + 100_000;
  endfunction

  // -------------------------------------------------------------- model of the registers
  function void set_one(int r, bit [31:0] v);
    allowed[r].delete();
    allowed[r].push_back(v);
  endfunction

  static function bit in_set(bit [31:0] v, bit [31:0] q[$]);
    foreach (q[i]) if (q[i] == v) return 1'b1;
    return 1'b0;
  endfunction

  static function string set_str(bit [31:0] q[$]);
    string s = "";
    foreach (q[i]) s = {s, (i > 0) ? " or " : "", $sformatf("%08h", q[i])};
    return s;
  endfunction

  // A core reset request was low at some time in [s, e] or rose less than margin ps before s.
  function bit ep_hit(longint s, longint e, longint margin);
    foreach (eps[i]) if (eps[i].a <= e && (eps[i].b < 0 || s <= eps[i].b + margin)) return 1'b1;
    return 1'b0;
  endfunction

  function bit ep_inside(longint s);
    foreach (eps[i]) if (eps[i].a <= s && (eps[i].b < 0 || s <= eps[i].b)) return 1'b1;
    return 1'b0;
  endfunction

  // One transfer, judged against the model. strict: no reset can meet it.
  task xfer_chk(bit wr, int r, bit [31:0] wd, bit strict);
    bit     [11:0] a = (r == NID) ? REG_ID : ofs[r];
    bit     [31:0] wv = (r == NID) ? 32'h0 : (wd & msk[r]);
    bit     [31:0] snap[$];
    bit     [31:0] rd;
    bit            err;
    bit            pre;
    longint        s;
    longint        e;
    string         ctx;
    if (r != NID) snap = allowed[r];
    pre = (env.apb_vif.presetn !== 1'b1);
    s = longint'($time);
    env.apb.xfer(wr, a, wd, rd, err);
    e = longint'($time);
    ctx = $sformatf("round %0d: %s %03h%s started at %0d ps, ended at %0d ps", round,
                    wr ? "write" : "read", a, wr ? $sformatf(" = %08h", wd) : "", s, e);
    n_xfer++;
    if (env.apb.last_abandoned) begin
      if (pre) begin
        n_unstarted++;  // PRESETn already low: the manager put nothing on the bus
        return;
      end
      n_cut++;
      if (strict) ri_log::error({ctx, ": cut by an APB reset after the round"});
      if (wr) n_cut_wr++;
      if (wr && !ep_hit(s, e, 0) && !in_set(wv, allowed[r])) begin
        allowed[r].push_back(wv);
        cut_open[r] = 1'b1;
        cut_val[r]  = wv;
      end
      return;
    end
    if (err) begin
      n_slverr++;
      if (strict || !ep_hit(s, e, PSLVERR_EDGES * t_apb +
                                      2 * PSLVERR_CORE * longint'(ri_test_apb_ctl::core_half_ps)))
        ri_log::error({ctx, ": PSLVERR, and no core reset met the transfer"});
      if (rd != 32'h0) ri_log::error($sformatf("%s: PSLVERR with PRDATA %08h, not zero", ctx, rd));
      return;
    end
    n_ok++;
    if (ep_inside(s))
      ri_log::error({ctx, ": completed without PSLVERR though it started in a core reset"});
    if (wr) begin
      if (!ep_hit(s, e, 0)) begin
        set_one(r, wv);
        cut_open[r] = 1'b0;
      end
    end else if (r == NID) begin
      if (rd != ID_RESET)
        ri_log::error($sformatf("%s: ID read %08h, expected %08h", ctx, rd, ID_RESET));
    end else if (!in_set(rd, snap)) begin
      ri_log::error($sformatf("%s: read %08h, expected %s", ctx, rd, set_str(snap)));
    end else if (!ep_hit(s, e, 0)) begin
      if (cut_open[r] && rd == cut_val[r]) n_cut_new++;
      else if (cut_open[r]) n_cut_old++;
      cut_open[r] = 1'b0;
      set_one(r, rd);
    end
  endtask

  // -------------------------------------------------------------- traffic and resets
  task traffic();
    tr_done = 1'b0;
    while (!tr_stop) begin
      int k = $urandom_range(99);
      int r = $urandom_range(NREG - 1);
      repeat ($urandom_range(2)) @(posedge env.apb_vif.pclk);
      if (k < 30) xfer_chk(1'b0, NID, 32'h0, 1'b0);
      else if (k < 65) xfer_chk(1'b1, r, $urandom(), 1'b0);
      else xfer_chk(1'b0, r, 32'h0, 1'b0);
      @(posedge env.apb_vif.pclk);
    end
    tr_done = 1'b1;
  endtask

  function longint rnd_ps(longint lo, longint hi);
    return lo + longint'($urandom_range(32'(hi - lo)));
  endfunction

  function longint width_ps();
    if ($urandom_range(99) < 30) return rnd_ps(t_apb / 5, 3 * t_apb);
    return rnd_ps(3 * t_apb, 50 * t_apb);
  endfunction

  function void draw(longint p_core, ref pulse_t pl[$]);
    longint t = 0;
    longint d;
    bit     lead = ($urandom_range(99) < 50);
    bit     f = 1'($urandom_range(1));
    int     k = $urandom_range(99);
    pl.delete();
    if (lead) begin
      longint w = rnd_ps(t_apb / 5, 8 * t_apb);
      pl.push_back('{st: 0, w: w, core: 1'($urandom_range(1))});
      t = w + rnd_ps(0, 8 * t_apb + 4 * p_core);
    end
    if (k < 40 || (lead && k < 65)) d = rnd_ps(-3 * t_apb / 2, 3 * t_apb / 2);
    else if (k < 82) d = rnd_ps(0, 40 * t_apb);
    else if (k < 92) d = -1;
    else d = -2;
    if (d == -1) begin
      // one after the other
      longint w = width_ps();
      pl.push_back('{st: t, w: w, core: f});
      pl.push_back('{st: t + w + rnd_ps(t_apb / 2, 20 * t_apb), w: width_ps(), core: !f});
    end else if (d == -2) begin
      pl.push_back('{st: t, w: width_ps(), core: f});
    end else begin
      pl.push_back('{st: t + ((d < 0) ? -d : 0), w: width_ps(), core: f});
      pl.push_back('{st: t + ((d > 0) ? d : 0), w: width_ps(), core: !f});
    end
  endfunction

  // Off the APB clock edges, so the agent and the synchronizers see a definite order.
  function longint off_edge(longint t);
    if ((t - t_edge) % (t_apb / 2) == 0) return t + 1;
    return t;
  endfunction

  task drive(pulse_t pl[$], longint t0);
    longint tm[$];
    bit     cr[$];
    bit     lv[$];
    foreach (pl[i]) begin
      tm.push_back(off_edge(t0 + pl[i].st));
      cr.push_back(pl[i].core);
      lv.push_back(1'b0);
      tm.push_back(off_edge(t0 + pl[i].st + pl[i].w));
      cr.push_back(pl[i].core);
      lv.push_back(1'b1);
    end
    // in time order (a handful of edges)
    for (int i = 1; i < tm.size(); i++)
      for (int j = i; j > 0 && tm[j] < tm[j-1]; j--) begin
        longint tt = tm[j];
        bit     c = cr[j];
        bit     l = lv[j];
        tm[j] = tm[j-1];
        cr[j] = cr[j-1];
        lv[j] = lv[j-1];
        tm[j-1] = tt;
        cr[j-1] = c;
        lv[j-1] = l;
      end
    foreach (tm[i]) begin
      if (tm[i] > longint'($time)) #(tm[i] - longint'($time));
      if (!lv[i]) begin
        n_falls[cr[i]]++;
        if (env.apb_vif.psel === 1'b1) n_in_xfer[cr[i]]++;
      end
      if (cr[i]) begin
        if (!lv[i]) begin
          eps.push_back('{a: longint'($time), b: -1});
          for (int r = 0; r < NREG; r++) begin
            set_one(r, rst[r]);
            cut_open[r] = 1'b0;
          end
        end else begin
          eps[eps.size()-1].b = longint'($time);
        end
        env.axi_vif.rst_n <= lv[i];
      end else begin
        env.apb_vif.presetn <= lv[i];
      end
    end
  endtask

  // Reads every register twice and ID once; nothing may meet them.
  task check_all();
    for (int r = 0; r < NREG; r++) xfer_chk(1'b0, r, 32'h0, 1'b1);
    xfer_chk(1'b0, NID, 32'h0, 1'b1);
    for (int r = 0; r < NREG; r++) begin
      if (allowed[r].size() != 1)
        ri_log::error($sformatf("round %0d: register %03h still %s after its read", round, ofs[r],
                                set_str(allowed[r])));
      xfer_chk(1'b0, r, 32'h0, 1'b1);
    end
  endtask

  // Classifies the round just run from its pulses and the probes.
  function void classify(pulse_t pl[$], int ratio);
    longint ovl = 0;
    bit     both_pin = 1'b0;
    bit     core_first = 1'b0;
    bit     two = 1'b0;
    foreach (pl[i])
      foreach (pl[j])
        if (pl[i].core && !pl[j].core) begin
          longint lo = (pl[i].st > pl[j].st) ? pl[i].st : pl[j].st;
          longint hi_i = pl[i].st + pl[i].w;
          longint hi_j = pl[j].st + pl[j].w;
          longint hi = (hi_i < hi_j) ? hi_i : hi_j;
          two = 1'b1;
          if (hi > lo) begin
            both_pin = 1'b1;
            ovl += hi - lo;
            core_first = (hi_i < hi_j);
          end
        end
    if (!two) n_single++;
    if (!both_pin) n_zero++;
    else if (core_first) n_rel_core++;
    else n_rel_apb++;
    if (both_pin) n_ovl[(ovl < t_apb) ? 0 : (ovl < 10 * t_apb) ? 1 : (ovl < 30 * t_apb) ? 2 : 3]++;
    if (ri_test_apb_ctl::n_lnk_both == 0) begin
      n_no_both++;
      ri_log::info($sformatf("round %0d: the link-reset triggers were never low together", round));
    end else begin
      int s = -1;
      for (int i = 0; i < NSTATE; i++) if (ri_test_apb_ctl::lnk_both_state == st_name[i]) s = i;
      if (s < 0)
        ri_log::error($sformatf("round %0d: link state %s at the first edge of both triggers low",
                                round, ri_test_apb_ctl::lnk_both_state));
      else begin
        n_state[s]++;
        n_state_rat[ratio][s]++;
        if (st_name[s] == "LNK_LEAVE" && !ri_test_apb_ctl::lnk_both_echoed) n_leave_wait++;
      end
      if (!both_pin) n_both_nopin++;
      ri_log::info($sformatf("round %0d: both triggers first low together in %s", round,
                             ri_test_apb_ctl::lnk_both_state));
    end
  endfunction

  task run_round(int ratio);
    pulse_t pl[$];
    longint t0;
    longint t_end = 0;
    string  s = "";
    int     n = 0;
    draw(2 * longint'(half_ps[ratio]), pl);
    foreach (pl[i]) begin
      s = {s, $sformatf(" %s %0d+%0d", pl[i].core ? "core" : "APB", pl[i].st, pl[i].w)};
      if (pl[i].st + pl[i].w > t_end) t_end = pl[i].st + pl[i].w;
    end
    ri_log::info($sformatf("round %0d: core clock period %0d ps, pulses (start+width ps):%s",
                           round, 2 * half_ps[ratio], s));
    eps.delete();
    ri_test_apb_ctl::n_lnk_both = 0;
    tr_stop = 1'b0;
    fork
      traffic();
    join_none
    repeat ($urandom_range(15, 2)) @(posedge env.apb_vif.pclk);
    #($urandom_range(32'(t_apb - 1)));
    t0 = longint'($time);
    drive(pl, t0);
    #(2 * PSLVERR_CORE * longint'(half_ps[ratio]));
    repeat ($urandom_range(40, 10)) @(posedge env.apb_vif.pclk);
    tr_stop = 1'b1;
    while (!tr_done && n++ < HANG_CYCLES) @(posedge env.apb_vif.pclk);
    if (!tr_done) begin
      ri_log::error($sformatf("round %0d: the traffic did not finish within %0d APB cycles",
                              round, HANG_CYCLES));
      return;
    end
    classify(pl, ratio);
    check_all();
  endtask

  virtual task body();
    int unsigned half0 = ri_test_apb_ctl::core_half_ps;
    string       s;
    need_probes();
    @(posedge env.apb_vif.pclk);
    t_edge = longint'($time);
    @(posedge env.apb_vif.pclk);
    t_apb = longint'($time) - t_edge;
    // after the test's set-up: ring bases written, the other three at their reset values
    for (int r = 0; r < NREG; r++) set_one(r, rst[r]);
    set_one(0, ring_base[31:0] & msk[0]);
    set_one(1, cpl_base[31:0] & msk[1]);
    round = 0;
    check_all();
    for (round = 1; round <= rounds; round++) begin
      int ratio = round % NRATIO;
      ri_test_apb_ctl::core_half_ps = half_ps[ratio];
      repeat (2) @(posedge env.axi_vif.clk);
      run_round(ratio);
    end
    ri_test_apb_ctl::core_half_ps = half0;
    repeat (2) @(posedge env.axi_vif.clk);
    // report
    s = "";
    for (int i = 0; i < NSTATE; i++) s = {s, $sformatf(" %s %0d", st_name[i], n_state[i])};
    ri_log::info($sformatf({"%0d rounds; both triggers first low together in:%s (LEAVE before",
                            " its echo %0d); never: %0d"}, rounds, s, n_leave_wait, n_no_both));
    for (int k = 0; k < NRATIO; k++) begin
      s = "";
      for (int i = 0; i < NSTATE; i++) s = {s, $sformatf(" %0d", n_state_rat[k][i])};
      ri_log::info($sformatf("  core clock period %0d ps (APB %0d ps): UP..LEAVE%s", 2 * half_ps[k],
                             t_apb, s));
    end
    ri_log::info($sformatf({"requests overlapping: %0d (core released first %0d, APB first %0d;",
                            " overlap <1 / 1-10 / 10-30 / >=30 APB cycles: %0d / %0d / %0d / %0d);",
                            " no overlap: %0d (one reset alone %0d; triggers still low together",
                            " %0d)"}, n_rel_core + n_rel_apb, n_rel_core, n_rel_apb, n_ovl[0],
                           n_ovl[1], n_ovl[2], n_ovl[3], n_zero, n_single, n_both_nopin));
    ri_log::info($sformatf({"resets asserted: APB %0d (%0d during a transfer), core %0d (%0d ",
                            "during a transfer)"}, n_falls[0], n_in_xfer[0], n_falls[1],
                           n_in_xfer[1]));
    ri_log::info($sformatf({"transfers: %0d started, %0d completed (%0d with PSLVERR), %0d cut ",
                            "(%0d writes; %0d cut writes read back new, %0d old), %0d not ",
                            "started (PRESETn low)"}, n_xfer - n_unstarted, n_ok + n_slverr,
                           n_slverr, n_cut, n_cut_wr, n_cut_new, n_cut_old, n_unstarted));
    for (int i = 0; i < NSTATE; i++)
      if (n_state[i] == 0)
        ri_log::error($sformatf("no round had both resets first seen low together in %s",
                                st_name[i]));
    if (n_leave_wait == 0)
      ri_log::error("no round had both resets first seen low together in LEAVE before its echo");
    if (n_rel_core == 0 || n_rel_apb == 0 || n_zero == 0)
      ri_log::error("a release order, or a round without overlap, was not reached");
    if (n_in_xfer[0] == 0 || n_in_xfer[1] == 0)
      ri_log::error("no APB reset or no core reset was asserted during a transfer");
    if (n_cut_wr == 0 || n_slverr == 0)
      ri_log::error("no write was cut by an APB reset, or no transfer completed with PSLVERR");
    // the test's set-up again, for the final checks
    init_regs();
    for (int r = 2; r < NREG; r++) env.apb.wr(ofs[r], rst[r]);
  endtask
endclass
