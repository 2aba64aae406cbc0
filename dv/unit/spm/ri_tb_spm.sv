// ri_tb_spm: unit testbench of the scratchpad (ri_spm_top), written from the scratchpad
// chapter and the architecture's scratchpad section. One harness drives all requester
// ports from a per-cycle loop: a request is held stable until accepted; every accepted
// read must return exactly SPM_RD_LAT cycles later with the data and poison of a
// reference memory model (per-byte data, per-sub-word poison, writes applied in their
// acceptance cycle, partial sub-words merged, injected double flips stored). It also checks
// at most one accepted request per bank per cycle, no ready without valid, and every wait
// against the documented starvation bound (starve_limit + 35). Tests (+TEST=):
//   random    all ports, random reads / full / partial / empty writes with poison, few words
//   ce_every  as random with a single-bit injection on every write (correct-on-read and
//             write-back under traffic; no uncorrectable report allowed)
//   starve    every port hammers one bank, starve_limit small then large: longest waits
//   prio      fixed-priority order and promotion, checked cycle by cycle against a model
//             of the starvation counters
//   inject    directed single and double flips, full and partial writes: corrected data,
//             o_ce, write-back, poison, one ERR_SPM_UE report, single-shot arming
//   scrub     whole memory initialised, scrubber on during random traffic, then a
//             corrected and an uncorrectable word found by the scrubber alone
//   wrpend    partial writes of the two write ports on clean and on uncorrectable
//             sub-words, alone and while reads of other uncorrectable words make the
//             write's report wait for the report merge
//   errstorm  uncorrectable words planted in every bank, then read back to back by every
//             read port and read-modify-written by both write ports at once, so that
//             reports arrive faster than the report merge takes them: every report must
//             come, with its requester; an error queue must have been full at least once
// Every test also checks o_wr_pend against the chapter (Write error reports pending): high
// in the three cycles after a partial write's acceptance, high in the cycle its expected
// report (a partial write on a sub-word the model holds uncorrectable) is on o_err, and
// high only then. Every test also predicts each ERR_SPM_UE report (a read of a word the
// model holds uncorrectable, a partial write on such a sub-word): each report on o_err
// must match a predicted one by address, with the requester of that read or write in
// info[19:16] (SPM_P_SCRUB for a scrubber report), and no predicted report may be missing
// at the end. The starvation bound is checked on waiting cycles in which the request's
// bank has no predicted report outstanding (a bank holds its reads while its error queue
// lacks room; scratchpad chapter, Error reports).
// +SEED=n seeds the generator. The last line is RESULT: PASS or RESULT: FAIL <reason>.
module ri_tb_spm;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam ri_cfg_pkg::cfg_t CFG =
`ifdef RI_CONFIG_SENSOR
      ri_cfg_pkg::CFG_SENSOR;
`else
      ri_cfg_pkg::CFG_VISION;
`endif

  localparam int unsigned WB    = CFG.WORD_BITS;
  localparam int unsigned NBY   = WB / 8;
  localparam int unsigned NSUB  = WB / SUB_BITS;
  localparam int unsigned WA    = spm_waddr_w(CFG);
  localparam int unsigned P     = SPM_PORTS;
  localparam int unsigned NB    = CFG.SPM_BANKS;
  localparam int unsigned BW    = spm_bank_w(CFG);
  localparam int unsigned WORDS = spm_words(CFG);
  localparam int unsigned CWB   = SUB_BITS + 1 + SUB_CHK;  // codeword bits per sub-word
  localparam int unsigned WAIT_EXTRA = 35;                  // documented bound: limit + 35
  localparam int unsigned WATCHDOG   = 400000;

  // fixed priority, highest first (scratchpad chapter, Arbitration)
  localparam int unsigned PRIO[P] = '{SPM_P_WVAL0, SPM_P_WVAL1, SPM_P_WMETA, SPM_P_WIN,
                                      SPM_P_VPP_RD, SPM_P_VPP_WR, SPM_P_DMA_WR, SPM_P_DMA_RD};

  // ---------------------------------------------------------------- DUT
  logic                       clk;
  logic                       rst_n;
  csr_t                       csr;
  logic     [P-1:0]           req_valid;
  logic     [P-1:0]           req_ready;
  logic     [P-1:0]           req_we;
  logic     [P-1:0][  WA-1:0] req_addr;
  logic     [P-1:0][  WB-1:0] req_wdata;
  logic     [P-1:0][ NBY-1:0] req_wstrb;
  logic     [P-1:0][NSUB-1:0] req_wpoison;
  logic     [P-1:0]           rsp_valid;
  logic     [P-1:0][  WB-1:0] rsp_rdata;
  logic     [P-1:0][NSUB-1:0] rsp_poison;
  err_evt_t                   err;
  logic                       ce;
  logic                       inj_done;
  logic     [P-1:0]           wr_pend;

  ri_spm_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr        (csr),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_we     (req_we),
      .i_req_addr   (req_addr),
      .i_req_wdata  (req_wdata),
      .i_req_wstrb  (req_wstrb),
      .i_req_wpoison(req_wpoison),
      .o_rsp_valid  (rsp_valid),
      .o_rsp_rdata  (rsp_rdata),
      .o_rsp_poison (rsp_poison),
      .o_err        (err),
      .o_ce         (ce),
      .o_inj_done   (inj_done),
      .o_wr_pend    (wr_pend)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- harness state
  typedef struct {
    bit                 we;
    logic [WA-1:0]      addr;
    logic [WB-1:0]      wdata;
    logic [NBY-1:0]     wstrb;
    logic [NSUB-1:0]    wpoison;
  } req_t;

  typedef struct {
    int unsigned        due;
    logic [WB-1:0]      data;
    logic [NSUB-1:0]    poison;
  } rsp_t;

  int unsigned     cyc;
  int unsigned     errors;
  string           first_error;
  bit              busy[P];
  req_t            cur[P];
  req_t            dq[P][$];        // directed requests, taken before random ones
  int unsigned     wait_cnt[P];
  int unsigned     max_wait[P];
  int unsigned     n_rd[P];
  int unsigned     n_wr[P];
  rsp_t            exp_q[P][$];
  logic [WB-1:0]   mem_d[int unsigned];
  logic [NSUB-1:0] mem_p[int unsigned];
  logic [NSUB-1:0] mem_ue[int unsigned];  // sub-words stored with a double flip
  int              pw_cyc[P];       // acceptance cycle of the port's last partial write
  int unsigned     wrep_q[P][$];    // words whose write report the port still owes
  int unsigned     wrep_seen;       // write reports matched on o_err
  // predicted uncorrectable reports: word, requester, bank; per bank the outstanding count
  typedef struct {
    int unsigned addr;
    int unsigned port;
  } rep_t;
  rep_t            exp_rep[$];
  int unsigned     pend_rep[NB];
  int unsigned     rep_matched;     // reports matched with a prediction
  bit              strict_rep;      // every report must have been predicted
  int unsigned     wait_room[P];    // waiting cycles with no report of the bank outstanding

  // random generator knobs
  bit              gen_on;
  int unsigned     gen_act[P];      // percent chance of a new request per idle cycle
  int unsigned     gen_wr;          // percent writes
  int unsigned     gen_partial;     // percent of writes with partial strobes
  int unsigned     gen_poison;      // percent chance per written sub-word of poison
  int unsigned     win_words;       // random addresses in [win_base, win_base + win_words)
  int unsigned     win_base;
  bit              hammer;          // all random addresses in bank 0
  bit              no_partial;      // reads and full writes only

  // checks and counters
  int unsigned     ce_cnt;
  int unsigned     err_cnt;
  int unsigned     inj_done_cnt;
  err_evt_t        err_log[$];
  bit              allow_err;       // uncorrectable reports expected
  bit              allow_ce;        // corrected reads expected
  bit              prio_check;
  int unsigned     prio_checked;
  int unsigned     prio_promoted;
  int unsigned     limit_max;       // largest starve_limit in force during the test
  int unsigned     lim_force;       // starve_limit in force in the scratchpad (registered)
  logic [CWB-1:0]  inj_model_mask;  // applied to the model at the next strobed write
  bit              inj_model_on;

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors < 30) $display("ERROR @cycle %0d: %s", cyc, msg);
  endtask

  function automatic int unsigned bank_of(input logic [WA-1:0] a);
    return (NB == 1) ? 0 : int'(a[BW-1:0]);
  endfunction

  function automatic logic [WB-1:0] rand_word();
    logic [WB-1:0] d;
    for (int i = 0; i < WB; i += 32) d[i+:32] = $urandom();
    return d;
  endfunction

  function automatic req_t make_rand_req();
    req_t r;
    int   b;
    r.we      = ($urandom_range(0, 99) < gen_wr);
    r.addr    = WA'(win_base + $urandom_range(0, win_words - 1));
    if (hammer) r.addr = WA'(($urandom_range(0, (win_words - 1)) * NB) % WORDS);
    r.wdata   = rand_word();
    r.wpoison = '0;
    r.wstrb   = '1;
    if (r.we) begin
      for (int s = 0; s < NSUB; s++) r.wpoison[s] = ($urandom_range(0, 99) < gen_poison);
      if (!no_partial && $urandom_range(0, 99) < gen_partial) begin
        for (int s = 0; s < NSUB; s++) begin
          b = $urandom_range(0, 3);
          // per sub-word: all strobes, none, or a random partial pattern
          if (b == 0) r.wstrb[s*8+:8] = 8'hFF;
          else if (b == 1) r.wstrb[s*8+:8] = 8'h00;
          else r.wstrb[s*8+:8] = 8'($urandom());
        end
        if ($urandom_range(0, 49) == 0) r.wstrb = '0;
      end
    end
    return r;
  endfunction

  // model update for an accepted write
  task automatic model_write(input req_t r, input int port);
    int unsigned     a;
    logic [WB-1:0]   d;
    logic [NSUB-1:0] p;
    logic [NSUB-1:0] ue;
    bit              first;
    bit              owes;
    a = int'(r.addr);
    if (!mem_d.exists(a)) begin
      mem_d[a] = 'x;
      mem_p[a] = '0;
    end
    if (!mem_ue.exists(a)) mem_ue[a] = '0;
    d = mem_d[a];
    p = mem_p[a];
    ue = mem_ue[a];
    first = 1'b1;
    owes = 1'b0;
    for (int s = 0; s < NSUB; s++) begin
      // a partial sub-word is read-modify-written: an uncorrectable read half is reported
      // (one report per write) and the sub-word is rewritten clean and poisoned
      if (r.wstrb[s*8+:8] != 8'h00 && r.wstrb[s*8+:8] != 8'hFF && ue[s]) owes = 1'b1;
      if (r.wstrb[s*8+:8] != 8'h00) ue[s] = 1'b0;
      if (r.wstrb[s*8+:8] == 8'hFF) p[s] = r.wpoison[s];
      else if (r.wstrb[s*8+:8] != 8'h00) p[s] = p[s] | r.wpoison[s];
      for (int y = 0; y < 8; y++) if (r.wstrb[s*8+y]) d[s*64+y*8+:8] = r.wdata[s*64+y*8+:8];
      // injection into the first written sub-word: a double flip is stored (the read
      // returns the data as stored, poisoned); a single flip is corrected on read
      if (inj_model_on && first && r.wstrb[s*8+:8] != 8'h00) begin
        first = 1'b0;
        if ($countones(inj_model_mask) >= 2) begin
          d[s*64+:64] = d[s*64+:64] ^ inj_model_mask[63:0];
          p[s]        = 1'b1;
          ue[s]       = 1'b1;
        end
      end
    end
    if (inj_model_on && r.wstrb != '0) inj_model_on = 1'b0;
    if (owes) begin
      wrep_q[port].push_back(a);
      expect_rep(a, port);
    end
    mem_d[a] = d;
    mem_p[a] = p;
    mem_ue[a] = ue;
  endtask

  function automatic void expect_rep(input int unsigned a, input int unsigned port);
    rep_t r;
    r.addr = a;
    r.port = port;
    exp_rep.push_back(r);
    pend_rep[bank_of(WA'(a))]++;
  endfunction

  // a report on o_err against the predictions: address, requester field
  task automatic check_report();
    int unsigned a;
    int unsigned port;
    bit          found;
    a     = int'(err.addr) / NBY;
    port  = int'(err.info[19:16]);
    found = 1'b0;
    if (err.info[31:20] != '0) fail($sformatf("report info %08h: bits 31:20 set", err.info));
    if (err.src == SRC_SCRUB) begin
      if (port != SPM_P_SCRUB)
        fail($sformatf("scrubber report at word %h names requester %0d", a, port));
      // the scrubber rewrote the word poisoned: later reads do not report it
      if (mem_ue.exists(a)) mem_ue[a] = '0;
    end
    foreach (exp_rep[i]) begin
      if (exp_rep[i].addr == a) begin
        if (err.src != SRC_SCRUB && exp_rep[i].port != port)
          fail($sformatf("report at word %h names requester %0d, expected %0d", a, port,
                         exp_rep[i].port));
        exp_rep.delete(i);
        pend_rep[bank_of(WA'(a))]--;
        found = 1'b1;
        rep_matched++;
        break;
      end
    end
    if (!found && err.src != SRC_SCRUB && strict_rep)
      fail($sformatf("report at word %h (requester %0d) not predicted", a, port));
  endtask

  function automatic bit is_partial(input logic [NBY-1:0] strb);
    for (int s = 0; s < NSUB; s++) if (strb[s*8+:8] != 8'h00 && strb[s*8+:8] != 8'hFF) return 1;
    return 0;
  endfunction

  // o_wr_pend against the chapter, in the current cycle
  task automatic check_wr_pend();
    bit rep_now[P];
    for (int p = 0; p < P; p++) begin
      rep_now[p] = 1'b0;
      if (err.valid === 1'b1 && err.src == SRC_SPM) begin
        foreach (wrep_q[p][i]) begin
          if (AXI_AW'(wrep_q[p][i] * NBY) == err.addr) begin
            rep_now[p] = 1'b1;
            wrep_q[p].delete(i);
            wrep_seen++;
            break;
          end
        end
      end
      if (pw_cyc[p] >= 0 && cyc - pw_cyc[p] >= 1 && cyc - pw_cyc[p] <= 3 && wr_pend[p] !== 1'b1)
        fail($sformatf("port %0d: o_wr_pend low %0d cycles after a partial write", p,
                       cyc - pw_cyc[p]));
      if (rep_now[p] && wr_pend[p] !== 1'b1)
        fail($sformatf("port %0d: o_wr_pend low while its write report is on o_err", p));
      if (wr_pend[p] === 1'b1 && !rep_now[p] && wrep_q[p].size() == 0 &&
          !(pw_cyc[p] >= 0 && cyc - pw_cyc[p] >= 1 && cyc - pw_cyc[p] <= 3))
        fail($sformatf("port %0d: o_wr_pend high with no write report to come", p));
      if (wr_pend[p] === 1'bx) fail($sformatf("port %0d: o_wr_pend unknown", p));
    end
  endtask

  // ---------------------------------------------------------------- one cycle
  task automatic step();
    bit              fire[P];
    int unsigned     nfire[NB];
    rsp_t            e;
    int unsigned     prom_set;
    int              best;
    int              winner;
    int unsigned     nreq0;
    @(negedge clk);
    // drive: directed first, then random
    for (int p = 0; p < P; p++) begin
      if (!busy[p]) begin
        if (dq[p].size() != 0) begin
          cur[p]  = dq[p].pop_front();
          busy[p] = 1'b1;
        end else if (gen_on && $urandom_range(0, 99) < gen_act[p]) begin
          cur[p]  = make_rand_req();
          busy[p] = 1'b1;
        end
        wait_cnt[p]  = 0;
        wait_room[p] = 0;
      end
      req_valid[p]   = busy[p];
      req_we[p]      = busy[p] ? cur[p].we : 1'b0;
      req_addr[p]    = busy[p] ? cur[p].addr : WA'($urandom());
      req_wdata[p]   = busy[p] ? cur[p].wdata : rand_word();
      req_wstrb[p]   = busy[p] ? cur[p].wstrb : NBY'($urandom());
      req_wpoison[p] = busy[p] ? cur[p].wpoison : NSUB'($urandom());
    end
    #1;
    foreach (nfire[b]) nfire[b] = 0;
    for (int p = 0; p < P; p++) begin
      if (req_ready[p] && !busy[p]) fail($sformatf("port %0d ready without valid", p));
      fire[p] = busy[p] && req_ready[p];
      if (fire[p]) nfire[bank_of(cur[p].addr)]++;
    end
    foreach (nfire[b]) if (nfire[b] > 1) fail($sformatf("bank %0d accepted %0d requests", b,
                                                         nfire[b]));
    // priority and promotion on bank 0 (hammer traffic, reads and full writes only)
    if (prio_check) begin
      prom_set = 0;
      best     = -1;
      winner   = -1;
      nreq0    = 0;
      for (int k = 0; k < P; k++) begin
        int p;
        p = PRIO[k];
        if (busy[p] && bank_of(cur[p].addr) == 0) begin
          nreq0++;
          if (best < 0) best = p;
          if (wait_cnt[p] >= lim_force) prom_set |= (1 << p);
        end
        if (fire[p] && bank_of(cur[p].addr) == 0) winner = p;
      end
      if (nreq0 != 0) begin
        prio_checked++;
        if (winner < 0) fail("bank 0 requested, nothing granted");
        else if (prom_set != 0) begin
          prio_promoted++;
          if (!prom_set[winner])
            fail($sformatf("port %0d granted over promoted ports %b", winner, prom_set));
        end else if (winner != best) begin
          fail($sformatf("port %0d granted, port %0d has higher priority", winner, best));
        end
      end
    end
    // responses due in this cycle
    for (int p = 0; p < P; p++) begin
      if (exp_q[p].size() != 0 && exp_q[p][0].due < cyc)
        fail($sformatf("port %0d: response for cycle %0d missed", p, exp_q[p][0].due));
      while (exp_q[p].size() != 0 && exp_q[p][0].due < cyc) void'(exp_q[p].pop_front());
      if (exp_q[p].size() != 0 && exp_q[p][0].due == cyc) begin
        e = exp_q[p].pop_front();
        if (rsp_valid[p] !== 1'b1) fail($sformatf("port %0d: no response in its cycle", p));
        else begin
          for (int s = 0; s < NSUB; s++) begin
            if (!$isunknown(e.data[s*64+:64]) && rsp_rdata[p][s*64+:64] !== e.data[s*64+:64])
              fail($sformatf("port %0d sub-word %0d: read %h expected %h", p, s,
                             rsp_rdata[p][s*64+:64], e.data[s*64+:64]));
            if (rsp_poison[p][s] !== e.poison[s])
              fail($sformatf("port %0d sub-word %0d: poison %b expected %b", p, s,
                             rsp_poison[p][s], e.poison[s]));
          end
        end
      end else if (rsp_valid[p] !== 1'b0) begin
        fail($sformatf("port %0d: response without a read", p));
      end
    end
    // reliability outputs
    if (ce === 1'b1) ce_cnt++;
    if (ce === 1'b1 && !allow_ce) fail("o_ce on clean traffic");
    if (inj_done === 1'b1) inj_done_cnt++;
    check_wr_pend();
    if (err.valid === 1'b1) begin
      err_cnt++;
      err_log.push_back(err);
      if (!allow_err) fail($sformatf("unexpected o_err class %0d addr %h", err.cls, err.addr));
      check_report();
    end
    @(posedge clk);
    lim_force = csr.starve_limit;  // the scratchpad registers it: in force from next cycle
    // acceptance: model and expected responses
    for (int p = 0; p < P; p++) begin
      if (fire[p]) begin
        if (wait_cnt[p] > max_wait[p]) max_wait[p] = wait_cnt[p];
        if (wait_room[p] > limit_max + WAIT_EXTRA)
          fail($sformatf("port %0d waited %0d cycles (%0d counted), bound %0d", p, wait_cnt[p],
                         wait_room[p], limit_max + WAIT_EXTRA));
        if (cur[p].we) begin
          model_write(cur[p], p);
          if (is_partial(cur[p].wstrb)) pw_cyc[p] = int'(cyc);
          n_wr[p]++;
        end else begin
          e.due = cyc + SPM_RD_LAT;
          if (mem_d.exists(int'(cur[p].addr))) begin
            e.data   = mem_d[int'(cur[p].addr)];
            e.poison = mem_p[int'(cur[p].addr)];
            // the read reports and rewrites the word poisoned
            if (mem_ue.exists(int'(cur[p].addr))) begin
              if (mem_ue[int'(cur[p].addr)] != '0) expect_rep(int'(cur[p].addr), p);
              mem_ue[int'(cur[p].addr)] = '0;
            end
          end else begin
            fail($sformatf("testbench read an uninitialised word %h", cur[p].addr));
            e.data   = 'x;
            e.poison = '0;
          end
          exp_q[p].push_back(e);
          n_rd[p]++;
        end
        busy[p] = 1'b0;
      end else if (busy[p]) begin
        wait_cnt[p]++;
        if (!(cur[p].we && !is_partial(cur[p].wstrb)) && pend_rep[bank_of(cur[p].addr)] != 0)
          ;  // the bank may hold this read for error-queue room: not counted
        else wait_room[p]++;
      end
    end
    cyc++;
  endtask

  // the harness runs one step() per cycle from reset on; tests act between the edges
  initial begin
    wait (rst_n === 1'b1);
    forever step();
  end

  task automatic run(input int unsigned n);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  // wait until directed queues are empty and every response has arrived
  task automatic drain();
    bit idle;
    int unsigned guard;
    guard = 0;
    do begin
      run(1);
      idle = 1'b1;
      for (int p = 0; p < P; p++) if (busy[p] || dq[p].size() != 0 || exp_q[p].size() != 0)
        idle = 1'b0;
      guard++;
    end while (!idle && guard < 100000);
    if (!idle) fail("drain did not finish");
    run(8);
  endtask

  function automatic req_t wr_req(input int unsigned a, input logic [WB-1:0] d,
                                  input logic [NBY-1:0] strb, input logic [NSUB-1:0] pois);
    req_t r;
    r.we      = 1'b1;
    r.addr    = WA'(a);
    r.wdata   = d;
    r.wstrb   = strb;
    r.wpoison = pois;
    return r;
  endfunction

  function automatic req_t rd_req(input int unsigned a);
    req_t r;
    r.we      = 1'b0;
    r.addr    = WA'(a);
    r.wdata   = '0;
    r.wstrb   = '0;
    r.wpoison = '0;
    return r;
  endfunction

  // full writes of random data to words [base, base + n), spread over all ports
  task automatic init_words(input int unsigned base, input int unsigned n);
    for (int unsigned i = 0; i < n; i++)
      dq[i%P].push_back(wr_req(base + i, rand_word(), '1, '0));
    drain();
  endtask

  task automatic set_limit(input int unsigned l);
    csr.starve_limit = 8'(l);
    if (l > limit_max) limit_max = l;
  endtask

  task automatic report_waits(input string tag);
    string s;
    s = "";
    for (int p = 0; p < P; p++) s = {s, $sformatf(" p%0d=%0d", p, max_wait[p])};
    $display("%s: starve_limit %0d, longest wait per port:%s (bound %0d)", tag,
             csr.starve_limit, s, limit_max + WAIT_EXTRA);
  endtask

  task automatic clear_waits();
    foreach (max_wait[p]) max_wait[p] = 0;
  endtask

  `include "ri_tb_spm_t_random.svh"
  `include "ri_tb_spm_t_starve.svh"
  `include "ri_tb_spm_t_prio.svh"
  `include "ri_tb_spm_t_inject.svh"
  `include "ri_tb_spm_t_scrub.svh"
  `include "ri_tb_spm_t_wrpend.svh"
  `include "ri_tb_spm_t_errstorm.svh"

  // ---------------------------------------------------------------- main
  initial begin
    string test_name;
    int    seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    $display("ri_tb_spm: test %s seed %0d, %0d banks of %0d-bit words", test_name, seed, NB, WB);
    cyc            = 0;
    errors         = 0;
    first_error    = "";
    csr            = '0;
    csr.scrub_interval = 24'd1;
    req_valid      = '0;
    req_we         = '0;
    req_addr       = '0;
    req_wdata      = '0;
    req_wstrb      = '0;
    req_wpoison    = '0;
    gen_on         = 1'b0;
    gen_wr         = 50;
    gen_partial    = 30;
    gen_poison     = 10;
    win_words      = 4 * NB;
    win_base       = 0;
    hammer         = 1'b0;
    no_partial     = 1'b0;
    ce_cnt         = 0;
    err_cnt        = 0;
    inj_done_cnt   = 0;
    allow_err      = 1'b0;
    allow_ce       = 1'b0;
    prio_check     = 1'b0;
    prio_checked   = 0;
    prio_promoted  = 0;
    limit_max      = 0;
    lim_force      = 0;
    inj_model_on   = 1'b0;
    inj_model_mask = '0;
    wrep_seen      = 0;
    rep_matched    = 0;
    strict_rep     = 1'b0;
    foreach (pend_rep[b]) pend_rep[b] = 0;
    for (int p = 0; p < P; p++) begin
      pw_cyc[p]   = -1;
      busy[p]     = 1'b0;
      wait_cnt[p] = 0;
      wait_room[p] = 0;
      max_wait[p] = 0;
      n_rd[p]     = 0;
      n_wr[p]     = 0;
      gen_act[p]  = 50;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        case (test_name)
          "random":   t_random(1'b0);
          "ce_every": t_random(1'b1);
          "starve":   t_starve();
          "prio":     t_prio();
          "inject":   t_inject();
          "scrub":    t_scrub();
          "wrpend":   t_wrpend();
          "errstorm": t_errstorm();
          default:    fail($sformatf("unknown test '%s'", test_name));
        endcase
      end
      begin
        wait (cyc >= WATCHDOG);
        fail($sformatf("watchdog: %0d cycles", WATCHDOG));
      end
    join_any
    // no predicted report may be missing (a lost report)
    foreach (exp_rep[i])
      fail($sformatf("report of word %h (requester %0d) never seen", exp_rep[i].addr,
                     exp_rep[i].port));
    $display("reports: %0d on o_err, %0d matched with a prediction", err_cnt, rep_matched);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  end
endmodule
