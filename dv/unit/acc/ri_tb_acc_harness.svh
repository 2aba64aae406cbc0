// ri_tb_acc_harness: per-cycle harness of the accumulator unit testbench. Each tick drives
// one group, one drain request and one release (or a flush or reset) on the virtual
// interface one time unit after the rising edge, updates the reference model and the
// expected events at issue, and checks the outputs at the falling edge. Two engines can
// fill the stimulus: the command side (pixel groups on alternating banks, random entries,
// gaps, markers, pg_last) and the post-processor side (drains every entry of a full bank
// in random order, then releases it). Checked every cycle: drain response exactly
// ACC_DRAIN_LAT cycles after its request with exact data and poison; o_bank_full rising
// the cycle after the pg_last group's write stage and falling the cycle after the
// release; o_err (class, source, address, syndrome, word index) one cycle after the
// decode stage; o_inj_done one cycle after each injected write; o_ce never ahead of the
// corrected reads and equal to them at the end; o_idle low while a group or drain is in
// its pipeline and high after a quiet period; no X on a control output. Tests extend this
// class and override run().
class ri_tb_acc_harness;
  virtual ri_tb_acc_if vif;
  csr_t                csr;

  // ---------------------------------------------------------------- harness state
  typedef struct {
    bit          bank;
    int unsigned entry;
    ent_data_t   d;
    ent_pois_t   p;
  } drn_exp_t;

  ri_tb_acc_model model;
  longint         cyc;
  int unsigned    errors;
  string          first_error;
  string          test_name;
  int unsigned    max_print;       // errors printed (+MAXERR=n)
  bit             trace;           // one line per cycle of stimulus and outputs (+TRACE)

  // stimulus of the next cycle
  bit             n_grp;
  grp_t           n_g;
  prod_t          n_prod;
  ppois_t         n_ppois;
  logic [S-1:0]   n_sv;
  row_t           n_row;
  bit             n_drn;
  bit             n_drn_bank;
  int unsigned    n_drn_entry;
  bit             n_rel;
  bit             n_rel_bank;
  bit             n_flush;
  bit             n_rst;

  // expectations, by the cycle they are due
  drn_exp_t       exp_drn[longint];
  err_evt_t       exp_err[longint];
  bit             exp_inj[longint];
  int unsigned    ce_at[longint];
  longint         ce_avail;        // corrected reads decoded so far
  longint         ce_seen;         // o_ce pulses seen
  bit             full_m[2];       // o_bank_full of the current cycle
  longint         full_set_at[2];
  longint         full_clr_at[2];
  bit             closed[2];       // pg_last issued: no group until released
  longint         busy_grp;        // o_idle must be low through this cycle: a group
  longint         busy_drn;        // o_idle must be low through this cycle: a drain
  longint         busy_grp_q;      // the two above before this cycle's issue
  longint         busy_drn_q;
  longint         last_act;        // last cycle with a group or drain
  bit             shot_used;       // a single-shot injection was applied
  bit             auto_disarm;     // clear inj_arm after o_inj_done (register file action)

  // counters
  int unsigned    n_groups;
  int unsigned    n_markers;
  int unsigned    n_drains;
  int unsigned    n_releases;
  int unsigned    n_pg;
  int unsigned    n_ce_exp;
  int unsigned    n_ue_exp;
  int unsigned    n_err_seen;
  int unsigned    n_inj_exp;
  int unsigned    n_inj_seen;
  int unsigned    n_poison_words;
  int unsigned    n_nonzero_words;
  int unsigned    n_zero_entries;
  int unsigned    n_postponed;

  // group generator knobs
  int unsigned    g_sv_pct;        // percent of valid slots
  int unsigned    g_prefix_pct;    // percent of groups with valid slots as a prefix
  int unsigned    g_one_row_pct;   // percent of groups with every slot in one row
  int unsigned    g_pois_pct;      // percent of groups carrying poisoned products
  int unsigned    g_ext_pct;       // percent of operands at the INT8 extremes

  function void fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= max_print) $display("ERROR @cycle %0d: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------- group construction
  function logic [7:0] rand_op();
    int unsigned x;
    x = $urandom_range(0, 99);
    if (x < g_ext_pct / 2) return 8'h80;
    if (x < g_ext_pct) return ($urandom_range(0, 1) != 0) ? 8'h7F : 8'h81;
    return 8'($urandom());
  endfunction

  // fills the next-cycle group: random slot valids, row tags, INT8 products and poison;
  // invalid slots carry arbitrary 32-bit values and poison that must be ignored
  function void mk_group(input bit b, input int unsigned e, input bit pg_last,
                         input bit marker);
    int unsigned nv;
    int unsigned one_row;
    bit          pois_grp;
    logic signed [7:0]  a;
    logic signed [7:0]  w;
    logic signed [31:0] pr;
    n_grp        = 1'b1;
    n_g          = '0;
    n_g.buf_id   = 1'($urandom());
    n_g.job_last = pg_last | 1'($urandom_range(0, 7) == 0);
    n_g.bank     = b;
    n_g.entry    = 8'(e);
    n_g.pg_last  = pg_last;
    n_g.dtype    = DT_INT8;
    n_g.marker   = marker;
    n_sv         = '0;
    if (!marker) begin
      if ($urandom_range(0, 99) < g_prefix_pct) begin
        nv = $urandom_range(1, S);
        for (int unsigned s = 0; s < nv; s++) n_sv[s] = 1'b1;
      end else begin
        for (int unsigned s = 0; s < S; s++) n_sv[s] = ($urandom_range(0, 99) < g_sv_pct);
        if (n_sv == '0) n_sv[$urandom_range(0, S - 1)] = 1'b1;
      end
    end
    one_row  = ($urandom_range(0, 99) < g_one_row_pct) ? $urandom_range(0, 3) : 4;
    pois_grp = ($urandom_range(0, 99) < g_pois_pct);
    for (int unsigned s = 0; s < S; s++) begin
      n_row[s] = (one_row < 4) ? 2'(one_row) : 2'($urandom());
      for (int unsigned p = 0; p < L; p++) begin
        if (n_sv[s]) begin
          a  = rand_op();
          w  = rand_op();
          pr = a * w;
          n_prod[s][p]  = pr;
          n_ppois[s][p] = pois_grp && ($urandom_range(0, 31) == 0);
        end else begin
          n_prod[s][p]  = $urandom();
          n_ppois[s][p] = 1'($urandom());
        end
      end
    end
  endfunction

  // a group whose valid slots all carry one product value into one row
  function void mk_group_const(input bit b, input int unsigned e, input int unsigned r,
                               input logic signed [31:0] v);
    mk_group(b, e, 1'b0, 1'b0);
    n_sv = '1;
    for (int unsigned s = 0; s < S; s++) begin
      n_row[s] = 2'(r);
      for (int unsigned p = 0; p < L; p++) begin
        n_prod[s][p]  = v;
        n_ppois[s][p] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------- expectations
  function void add_err(input longint c, input bit b, input int unsigned e,
                        input logic [6:0] syn);
    err_evt_t ev;
    ev       = '0;
    ev.valid = 1'b1;
    ev.cls   = ERR_ACC_UE;
    ev.src   = SRC_ACC;
    ev.addr  = AXI_AW'(int'(b) * E + e);
    ev.info  = {16'h0, 1'b0, syn, 8'h00};
    n_ue_exp++;
    if (!exp_err.exists(c)) exp_err[c] = ev;
    else fail("testbench: two uncorrectable reports due in one cycle");
  endfunction

  function void add_ce(input longint c);
    n_ce_exp++;
    if (ce_at.exists(c)) ce_at[c]++;
    else ce_at[c] = 1;
  endfunction

  function void drop_after(input longint c);
    longint k[$];
    foreach (exp_drn[i]) if (i > c) k.push_back(i);
    foreach (k[i]) exp_drn.delete(k[i]);
    k.delete();
    foreach (exp_err[i]) if (i > c) k.push_back(i);
    foreach (k[i]) exp_err.delete(k[i]);
    k.delete();
    foreach (exp_inj[i]) if (i > c) k.push_back(i);
    foreach (k[i]) exp_inj.delete(k[i]);
    k.delete();
    foreach (ce_at[i]) if (i > c) k.push_back(i);
    foreach (k[i]) ce_at.delete(k[i]);
  endfunction

  // bank b can take a group in the next cycle
  function bit bank_free_next(input bit b);
    return (!closed[b] && !full_m[b]) || (full_clr_at[b] == cyc + 1);
  endfunction

  function bit inj_active();
    return csr.inj_arm && (csr.inj_target == INJ_ACC) && (csr.inj_every || !shot_used);
  endfunction

  // ---------------------------------------------------------------- issue-time model
  function void issue_group();
    ent_data_t     sum;
    ent_pois_t     psum;
    logic [CW-1:0] flip;
    rd_res_t       r;
    int unsigned   b;
    int unsigned   e;
    b = n_g.bank;
    e = n_g.entry;
    if (full_m[b] || closed[b]) fail($sformatf("testbench: group for closed bank %0d", b));
    if (e >= E) fail($sformatf("testbench: entry %0d out of range", e));
    n_groups++;
    last_act   = cyc;
    busy_grp   = cyc + 3;
    if (n_g.marker) begin
      n_markers++;
    end else begin
      model.reduce(n_prod, n_ppois, n_sv, n_row, sum, psum);
      flip = '0;
      if (inj_active()) begin
        flip      = csr.inj_mask[CW-1:0];
        shot_used = !csr.inj_every;
        exp_inj[cyc + STG_W + 1] = 1'b1;
        n_inj_exp++;
      end
      if (trace)
        $display("U %0d b%0d e%0d valid %b dist %0d stored flips %h write flips %h", cyc, b, e,
                 model.valid[b][e], cyc - model.wr_cyc[b][e], model.wr_flip[b][e], flip);
      r = model.update(b, e, sum, psum, cyc, flip);
      if (r.kind == RD_CE) add_ce(cyc + UPD_DEC);
      if (r.kind == RD_UE) add_err(cyc + UPD_DEC + 1, 1'(b), e, r.syndrome);
    end
    if (n_g.pg_last) begin
      closed[b]      = 1'b1;
      full_set_at[b] = cyc + STG_W + 1;
      n_pg++;
    end
  endfunction

  function void issue_drain();
    drn_exp_t x;
    rd_res_t  r;
    if (!full_m[n_drn_bank]) fail($sformatf("testbench: drain of bank %0d not full", n_drn_bank));
    if (n_rel && n_rel_bank == n_drn_bank) fail("testbench: drain and release of one bank");
    x.bank  = n_drn_bank;
    x.entry = n_drn_entry;
    r = model.drain(n_drn_bank, n_drn_entry, x.d, x.p);
    exp_drn[cyc + ACC_DRAIN_LAT] = x;
    if (r.kind == RD_CE) add_ce(cyc + DRN_DEC);
    if (r.kind == RD_UE) add_err(cyc + DRN_DEC + 1, n_drn_bank, n_drn_entry, r.syndrome);
    n_drains++;
    last_act = cyc;
    busy_drn = cyc + 2;
  endfunction

  function void issue_release();
    if (!full_m[n_rel_bank]) fail($sformatf("testbench: release of bank %0d not full",
                                            n_rel_bank));
    model.allocate(n_rel_bank);
    full_clr_at[n_rel_bank] = cyc + 1;
    n_releases++;
  endfunction

  // ---------------------------------------------------------------- engines
  // command side: pixel groups on alternating banks
  bit             cp_on;
  bit             cp_bank;
  bit             cp_active;
  int unsigned    cp_pg_left;      // pixel groups still to issue
  int unsigned    cp_left;         // groups left in the current pixel group
  int unsigned    cp_nent;         // entries of the pass
  int unsigned    cp_last;         // entry of the previous group
  int unsigned    cp_gap;
  int unsigned    cp_dense_pct;    // percent of back-to-back groups
  int unsigned    cp_same_pct;     // percent of groups to the previous entry
  int unsigned    cp_near_pct;     // percent of groups to one of the last four entries
  int unsigned    cp_marker_pct;   // percent of marker groups inside a pixel group
  int unsigned    cp_mlast_pct;    // percent of pixel groups closed by a marker
  int unsigned    cp_hist[4];

  // post-processor side: drain every entry of a full bank, then release it
  bit             vpp_on;
  bit             vpp_active;
  bit             vpp_bank;
  bit             vpp_queue[$];    // full banks in the order they filled
  int unsigned    vpp_list[$];
  int unsigned    vpp_pct;         // percent of cycles with a drain request
  int unsigned    vpp_rel_wait;    // cycles from the last drain request to the release
  longint         vpp_last;

  function void engines_reset();
    cp_active  = 1'b0;
    cp_bank    = 1'b0;
    vpp_active = 1'b0;
    vpp_queue.delete();
    vpp_list.delete();
  endfunction

  function void cp_knobs();
    cp_dense_pct  = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(20, 95);
    cp_same_pct   = $urandom_range(0, 70);
    cp_near_pct   = $urandom_range(0, 60);
    cp_marker_pct = $urandom_range(0, 15);
    cp_mlast_pct  = $urandom_range(10, 60);
    g_sv_pct      = $urandom_range(5, 100);
    g_prefix_pct  = $urandom_range(0, 60);
    g_one_row_pct = $urandom_range(0, 30);
    g_pois_pct    = $urandom_range(0, 30);
    g_ext_pct     = $urandom_range(0, 40);
  endfunction

  function void cp_step();
    int unsigned e;
    int unsigned x;
    bit          last;
    bit          mk;
    if (!cp_on || n_grp) return;
    if (!cp_active) begin
      if (cp_pg_left == 0 || !bank_free_next(cp_bank)) return;
      cp_active = 1'b1;
      cp_nent   = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4) : $urandom_range(1, E);
      cp_left   = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 3)
                                              : $urandom_range(2, 3 * cp_nent + 8);
      cp_last   = $urandom_range(0, cp_nent - 1);
      cp_gap    = 0;
      foreach (cp_hist[i]) cp_hist[i] = cp_last;
      cp_knobs();
    end
    if (cp_gap != 0) begin
      cp_gap--;
      return;
    end
    x = $urandom_range(0, 99);
    if (x < cp_same_pct) e = cp_last;
    else if (x < cp_same_pct + cp_near_pct) e = cp_hist[$urandom_range(0, 3)];
    else e = $urandom_range(0, cp_nent - 1);
    last = (cp_left == 1);
    mk   = last ? ($urandom_range(0, 99) < cp_mlast_pct) : ($urandom_range(0, 99) < cp_marker_pct);
    mk_group(cp_bank, e, last, mk);
    if (!mk) begin
      cp_hist = '{cp_last, cp_hist[0], cp_hist[1], cp_hist[2]};
      cp_last = e;
    end
    cp_left--;
    if (cp_left == 0) begin
      cp_active = 1'b0;
      cp_bank   = !cp_bank;
      cp_pg_left--;
    end
    if ($urandom_range(0, 99) >= cp_dense_pct) begin
      cp_gap = ($urandom_range(0, 3) == 0) ? $urandom_range(5, 9) : $urandom_range(1, 4);
    end
  endfunction

  function void vpp_step();
    int unsigned k;
    int unsigned t;
    if (!vpp_on) return;
    // release once every entry was requested and the chosen wait has passed
    if (vpp_active && vpp_list.size() == 0 && cyc + 1 - vpp_last >= vpp_rel_wait) begin
      n_rel      = 1'b1;
      n_rel_bank = vpp_bank;
      vpp_active = 1'b0;
    end
    if (!vpp_active && vpp_queue.size() != 0) begin
      vpp_bank   = vpp_queue.pop_front();
      vpp_active = 1'b1;
      vpp_list.delete();
      for (int unsigned e = 0; e < E; e++) vpp_list.push_back(e);
      vpp_list.shuffle();
      k = $urandom_range(0, 3);
      repeat (k) vpp_list.insert($urandom_range(0, vpp_list.size()), $urandom_range(0, E - 1));
      vpp_pct      = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(30, 100);
      t            = $urandom_range(0, 3);
      vpp_rel_wait = (t == 0) ? 1 : (t == 1) ? $urandom_range(2, 4) : $urandom_range(4, 12);
      vpp_last     = cyc;
    end
    if (vpp_active && vpp_list.size() != 0 && $urandom_range(0, 99) < vpp_pct &&
        !(n_rel && n_rel_bank == vpp_bank)) begin
      n_drn       = 1'b1;
      n_drn_bank  = vpp_bank;
      n_drn_entry = vpp_list.pop_front();
      vpp_last    = cyc + 1;
    end
  endfunction

  // ---------------------------------------------------------------- one cycle
  function void drive();
    vif.rst_n     = !n_rst;
    vif.valid     = n_grp;
    vif.grp_valid = n_grp;
    if (n_grp) begin
      vif.grp         = n_g;
      vif.prod        = n_prod;
      vif.prod_poison = n_ppois;
      vif.slot_valid  = n_sv;
      vif.row         = n_row;
    end else begin
      vif.grp         = $bits(grp_t)'($urandom());
      vif.slot_valid  = S'($urandom());
      vif.row         = row_t'({$urandom(), $urandom()});
      for (int unsigned s = 0; s < S; s++) begin
        for (int unsigned p = 0; p < L; p++) begin
          vif.prod[s][p]        = $urandom();
          vif.prod_poison[s][p] = 1'($urandom());
        end
      end
    end
    vif.drain_valid     = n_drn;
    vif.drain_bank      = n_drn ? n_drn_bank : 1'($urandom());
    vif.drain_entry     = n_drn ? EW'(n_drn_entry) : EW'($urandom());
    vif.bank_release    = n_rel;
    vif.bank_release_id = n_rel ? n_rel_bank : 1'($urandom());
    vif.flush           = n_flush;
    vif.csr             = csr;
  endfunction

  function void account();
    for (int b = 0; b < 2; b++) begin
      if (full_set_at[b] == cyc) begin
        full_m[b] = 1'b1;
        vpp_queue.push_back(1'(b));
      end
      if (full_clr_at[b] == cyc) begin
        full_m[b] = 1'b0;
        closed[b] = 1'b0;
      end
    end
    if (!csr.inj_arm) shot_used = 1'b0;
    busy_grp_q = busy_grp;
    busy_drn_q = busy_drn;
    if (n_rst) begin
      model.reset_all();
      drop_after(cyc - 1);
      full_m      = '{1'b0, 1'b0};
      closed      = '{1'b0, 1'b0};
      full_set_at = '{-1, -1};
      full_clr_at = '{-1, -1};
      shot_used   = 1'b0;
      ce_avail    = 0;
      ce_seen     = 0;
      busy_grp    = 0;
      busy_drn    = 0;
      last_act    = cyc - IDLE_QUIET;
      if (n_grp || n_drn || n_rel || n_flush) fail("testbench: stimulus during reset");
      return;
    end
    if (n_flush) begin
      if (n_grp || n_drn || n_rel) fail("testbench: stimulus in the flush cycle");
      if (csr.inj_arm) fail("testbench: flush with injection armed");
      model.reset_all();
      drop_after(cyc);
      full_set_at = '{-1, -1};
      full_clr_at = '{cyc + 1, cyc + 1};
      busy_grp    = cyc;
      busy_drn    = cyc;
      last_act    = cyc - IDLE_QUIET;
      return;
    end
    if (n_grp) issue_group();
    if (n_drn) issue_drain();
    if (n_rel) issue_release();
  endfunction

  function void check();
    drn_exp_t x;
    err_evt_t ev;
    bit       quiet;
    if (trace)
      $display("T %0d rst %b grp %b b%0d e%0d m%b pl%b | drn %b b%0d e%0d | rel %b b%0d | fl %b |"
               , cyc, n_rst, n_grp, n_g.bank, n_g.entry, n_g.marker, n_g.pg_last, n_drn,
               n_drn_bank, n_drn_entry, n_rel, n_rel_bank, n_flush,
               " full %b rsp %b err %b ce %b inj %b idle %b", vif.bank_full,
               vif.drain_rsp_valid, vif.err.valid, vif.ce, vif.inj_done, vif.idle);
    if (n_rst) return;
    if ($isunknown({vif.bank_full, vif.drain_rsp_valid, vif.err.valid, vif.ce, vif.inj_done,
                    vif.idle}))
      fail($sformatf("X on a control output: full %b drain %b err %b ce %b inj %b idle %b",
                     vif.bank_full, vif.drain_rsp_valid, vif.err.valid, vif.ce, vif.inj_done,
                     vif.idle));
    // drain responses
    if (exp_drn.exists(cyc)) begin
      x = exp_drn[cyc];
      exp_drn.delete(cyc);
      if (vif.drain_rsp_valid !== 1'b1) begin
        fail($sformatf("no drain response for bank %0d entry %0d", x.bank, x.entry));
      end else begin
        for (int unsigned r = 0; r < ACC_ROWS; r++) begin
          for (int unsigned p = 0; p < L; p++) begin
            if (vif.drain_data[r][p] !== x.d[r][p])
              fail($sformatf("drain bank %0d entry %0d row %0d lane %0d: %h expected %h",
                             x.bank, x.entry, r, p, vif.drain_data[r][p], x.d[r][p]));
            if (vif.drain_poison[r][p] !== x.p[r][p])
              fail($sformatf("drain bank %0d entry %0d row %0d lane %0d: poison %b exp %b",
                             x.bank, x.entry, r, p, vif.drain_poison[r][p], x.p[r][p]));
            if (x.p[r][p]) n_poison_words++;
            if (x.d[r][p] != 0) n_nonzero_words++;
          end
        end
        if (x.d == '0) n_zero_entries++;
      end
    end else if (vif.drain_rsp_valid !== 1'b0) begin
      fail("drain response without a request");
    end
    // bank full flags
    if (vif.bank_full !== {full_m[1], full_m[0]})
      fail($sformatf("o_bank_full %b expected %b", vif.bank_full, {full_m[1], full_m[0]}));
    // uncorrectable reports
    if (vif.err.valid === 1'b1) n_err_seen++;
    if (exp_err.exists(cyc)) begin
      ev = exp_err[cyc];
      exp_err.delete(cyc);
      if (vif.err.valid !== 1'b1)
        fail($sformatf("missing ERR_ACC_UE report, addr %0d", ev.addr));
      else if (vif.err.cls !== ev.cls || vif.err.src !== ev.src || vif.err.addr !== ev.addr ||
               vif.err.info[15:0] !== ev.info[15:0])
        fail($sformatf("o_err cls %0d src %0d addr %0d info %h, expected %0d %0d %0d %h",
                       vif.err.cls, vif.err.src, vif.err.addr, vif.err.info, ev.cls, ev.src,
                       ev.addr, ev.info));
    end else if (vif.err.valid !== 1'b0) begin
      fail($sformatf("unexpected o_err cls %0d addr %0d info %h", vif.err.cls, vif.err.addr,
                     vif.err.info));
    end
    // injection
    if (vif.inj_done === 1'b1) n_inj_seen++;
    if (exp_inj.exists(cyc)) begin
      exp_inj.delete(cyc);
      if (vif.inj_done !== 1'b1) fail("missing o_inj_done");
      if (auto_disarm && !csr.inj_every) csr.inj_arm = 1'b0;
    end else if (vif.inj_done !== 1'b0) begin
      fail("unexpected o_inj_done");
    end
    // corrected reads
    if (ce_at.exists(cyc)) begin
      ce_avail += ce_at[cyc];
      ce_at.delete(cyc);
    end
    if (vif.ce === 1'b1) ce_seen++;
    if (ce_seen > ce_avail) begin
      fail($sformatf("o_ce pulse %0d with %0d corrected reads", ce_seen, ce_avail));
      ce_seen = ce_avail;
    end
    // idle
    quiet = (cyc - last_act >= IDLE_QUIET) && !n_grp && !n_drn && !n_flush;
    if (cyc <= busy_grp_q && vif.idle !== 1'b0) fail("o_idle high with a group in flight");
    if (cyc <= busy_drn_q && vif.idle !== 1'b0) fail("o_idle high with a drain in flight");
    if (quiet && vif.idle !== 1'b1) fail("o_idle low with nothing in flight");
  endfunction

  function void clear_next();
    n_grp   = 1'b0;
    n_drn   = 1'b0;
    n_rel   = 1'b0;
    n_flush = 1'b0;
    n_rst   = 1'b0;
  endfunction

  // both paths failing in one cycle: the chapter orders the reports but leaves the
  // second one's cycle open, so the testbench postpones such a drain by one cycle
  function void resolve();
    if (n_grp && !n_g.marker && n_drn && !n_rst && !n_flush &&
        model.update_ue(n_g.bank, n_g.entry, cyc + 1) &&
        model.drain_ue(n_drn_bank, n_drn_entry)) begin
      n_drn = 1'b0;
      vpp_list.push_front(n_drn_entry);
      n_postponed++;
    end
  endfunction

  task tick();
    resolve();
    @(posedge vif.clk);
    cyc++;
    if (cyc > WATCHDOG) begin
      fail($sformatf("watchdog: %0d cycles", WATCHDOG));
      finish_test();
    end
    #1;
    drive();
    account();
    @(negedge vif.clk);
    check();
    clear_next();
  endtask

  // ---------------------------------------------------------------- test helpers
  task step();
    vpp_step();
    cp_step();
    tick();
  endtask

  task idle_cycles(input int unsigned n);
    repeat (n) step();
  endtask

  task send(input bit b, input int unsigned e, input bit pg_last = 1'b0,
            input bit marker = 1'b0);
    mk_group(b, e, pg_last, marker);
    step();
  endtask

  task send_const(input bit b, input int unsigned e, input int unsigned r,
                  input logic signed [31:0] v);
    mk_group_const(b, e, r, v);
    step();
  endtask

  task wait_free(input bit b);
    while (!bank_free_next(b)) step();
  endtask

  // every pixel group issued, drained and released, and the pipelines quiet
  task settle();
    while ((cp_on && (cp_pg_left != 0 || cp_active)) || vpp_active ||
           vpp_queue.size() != 0 || closed[0] || closed[1] || full_m[0] || full_m[1])
      step();
    idle_cycles(24);
  endtask

  task do_reset(input int unsigned n);
    repeat (n) begin
      n_rst = 1'b1;
      tick();
    end
    engines_reset();
  endtask

  task do_flush();
    n_flush = 1'b1;
    tick();
    engines_reset();
  endtask

  function void set_inj(input bit arm, input bit every, input logic [3:0] target,
                        input logic [CW-1:0] flips);
    csr.inj_arm    = arm;
    csr.inj_every  = every;
    csr.inj_target = target;
    csr.inj_mask   = {33'({$urandom(), 1'b1}), 40'h0};  // upper bits must be ignored
    csr.inj_mask[CW-1:0] = flips;
  endfunction

  function logic [CW-1:0] one_flip(input int unsigned i);
    logic [CW-1:0] f;
    f    = '0;
    f[i] = 1'b1;
    return f;
  endfunction

  function logic [CW-1:0] two_flips();
    int unsigned i;
    int unsigned j;
    i = $urandom_range(0, CW - 1);
    do j = $urandom_range(0, CW - 1); while (j == i);
    return one_flip(i) | one_flip(j);
  endfunction

  function void summary();
    $display("%s/%s: %0d groups (%0d markers), %0d pixel groups, %0d drains, %0d releases",
             test_name, CFG_NAME, n_groups, n_markers, n_pg, n_drains, n_releases);
    $display("  update distance 1..4: %0d %0d %0d %0d, >=5: %0d, first updates %0d",
             model.n_dist[1], model.n_dist[2], model.n_dist[3], model.n_dist[4],
             model.n_dist[5], model.n_first);
    $display("  drained words: %0d non-zero, %0d poisoned; %0d all-zero entries",
             n_nonzero_words, n_poison_words, n_zero_entries);
    $display("  corrected %0d/%0d seen/expected, uncorrectable %0d/%0d, injections %0d/%0d",
             ce_seen, n_ce_exp, n_err_seen, n_ue_exp, n_inj_seen, n_inj_exp);
  endfunction

  function void finish_test();
    if (exp_drn.size() != 0) fail($sformatf("%0d drain responses never seen", exp_drn.size()));
    if (exp_err.size() != 0) fail($sformatf("%0d error reports never seen", exp_err.size()));
    if (exp_inj.size() != 0) fail($sformatf("%0d o_inj_done never seen", exp_inj.size()));
    if (ce_seen != ce_avail || ce_at.size() != 0)
      fail($sformatf("o_ce pulses %0d, corrected reads %0d", ce_seen, ce_avail));
    summary();
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  endfunction

  function void require(input bit cond, input string what);
    if (!cond) fail($sformatf("test did not reach: %s", what));
  endfunction

  `include "ri_tb_acc_t_fwd.svh"
  `include "ri_tb_acc_t_random.svh"
  `include "ri_tb_acc_t_wrap.svh"
  `include "ri_tb_acc_t_reset.svh"
  `include "ri_tb_acc_t_flush.svh"
  `include "ri_tb_acc_t_inject.svh"

  // ---------------------------------------------------------------- construction
  function new(input virtual ri_tb_acc_if v, input string name);
    logic [$bits(csr_t)+31:0] csr_bits;
    vif       = v;
    test_name = name;
    model     = new();
    cyc       = 0;
    errors    = 0;
    if (!$value$plusargs("MAXERR=%d", max_print)) max_print = 30;
    trace = $test$plusargs("TRACE");
    // fields other than injection are unused by the accumulator: random
    for (int unsigned i = 0; i < $bits(csr_t); i += 32) csr_bits[i+:32] = $urandom();
    csr            = csr_bits[$bits(csr_t)-1:0];
    csr.inj_arm    = 1'b0;
    csr.inj_target = INJ_NONE;
    auto_disarm    = 1'b1;
    full_m         = '{1'b0, 1'b0};
    closed         = '{1'b0, 1'b0};
    full_set_at    = '{-1, -1};
    full_clr_at    = '{-1, -1};
    cp_on          = 1'b0;
    vpp_on         = 1'b1;
    cp_pg_left     = 0;
    cp_knobs();
    engines_reset();
    clear_next();
  endfunction

  // the test body
  virtual task run();
  endtask

  // reset from the random initial state, the test, the final checks
  task main();
    $display("ri_tb_acc: test %s, config %s, %0d slots x %0d lanes, %0d entries per bank",
             test_name, CFG_NAME, S, L, E);
    do_reset($urandom_range(3, 8));
    run();
    finish_test();
  endtask
endclass
