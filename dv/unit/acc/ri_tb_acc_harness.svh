// ri_tb_acc_harness: per-cycle harness of the accumulator unit testbench. Each tick drives
// one group, one drain request and one release (or a flush or reset) on the virtual
// interface one time unit after the rising edge, updates the reference model and the
// expected events at issue, and checks the outputs at the falling edge. Two engines can
// fill the stimulus: the command side (pixel groups on alternating banks, random entries,
// gaps, markers, pg_last) and the post-processor side (drains every entry of a full bank
// in random order, then releases it). Checked every cycle: drain response exactly
// ACC_DRAIN_LAT cycles after its request with exact data and poison; o_bank_full rising
// the cycle after the pg_last group's write stage and falling the cycle after the
// release; o_err (class, source, address, whole info: syndrome, word index, lost flag
// clear) in the order of a reference report queue (reports due in a cycle in the order
// update, fold, drain, one leaving per cycle from one cycle after the decode stage);
// groups held while the unit's report-queue hold has been up for hold_lim cycles;
// o_inj_done one cycle after each injected write; o_ce never ahead of the corrected reads
// and equal to them at the end; o_idle low while a group or drain is in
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
  typedef struct {
    err_evt_t    ev;
    bit          drn;   // the report's path: 1 drain, 0 update or fold
    int unsigned rank;  // order within a cycle: 0 update, 1 fold, 2 drain
  } rpt_exp_t;
  rpt_exp_t       exp_err[longint][$];  // reports by the cycle they leave without contention
  rpt_exp_t       err_pend[$];     // reference report queue: due, not seen yet
  int unsigned    err_pend_max;    // its largest size
  int unsigned    n_err_queued;    // reports that found an older one waiting
  int unsigned    n_err_q_fold;    // ... fold reports among them
  int unsigned    n_err_q_drn;     // ... drain reports among them
  bit             both_ok;         // let update and drain find errors in one cycle
  // report-queue hold: groups wait once it has been up for hold_lim cycles (1..6)
  int unsigned    hold_lim;
  int unsigned    hold_run;        // cycles the hold has been up, to the last check
  int unsigned    n_hold_cyc;      // cycles with the hold up
  int unsigned    n_held;          // cycles a group waited for the hold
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

  // ---------------------------------------------------------------- INT4 layers
  // Groups of an INT4 layer (dataflow chapter, Weight groups (INT4)): grp.int4 on every
  // group of the pixel group, logical entries below E/2, grp.gend with a scale record on
  // the groups that close a weight group (a null tile: a gend marker group). Spacing as
  // the scheduler keeps it: no group of a (bank, entry) in the cycle after a gend group of
  // it (i4_d1_ok lets a directed test place a group without gend there, which the unit
  // also handles), plus the FP32 spacing of W4A16 partials.
  bit             i4_on;           // the engines issue INT4 groups
  int unsigned    i4_gend_pct;     // percent of groups with gend
  int unsigned    i4_null_pct;     // percent of gend groups that are null tiles
  int unsigned    i4_spec_pct;     // percent of special scales
  int unsigned    i4_scp_pct;      // percent of poisoned scale records
  bit             i4_d1_ok;
  longint         glast[2][256];   // issue cycle of the last gend group of (bank, entry)
  longint         i4last[2][256];  // issue cycle of the last INT4 update of (bank, entry)
  int unsigned    n_pg_dist[I4DIST_MAX+1];  // non-gend update after a gend, by distance
  int unsigned    n_gg_dist[I4DIST_MAX+1];  // gend after a gend of the entry, by distance
  int unsigned    n_gend, n_null, n_scale_spec, n_late, n_i4_inj;

  function logic [15:0] rand_scale();
    logic [15:0] v;
    v       = 16'($urandom());
    v[14:7] = 8'($urandom_range(112, 140));
    if ($urandom_range(0, 99) < i4_spec_pct) begin
      n_scale_spec++;
      case ($urandom_range(0, 7))
        0: v = 16'h0000;
        1: v = 16'h8000;
        2: v = 16'h7F80;
        3: v = 16'hFF80;
        4: v = {1'($urandom()), 8'hFF, 7'($urandom_range(1, 127))};              // NaN
        5: v = {1'($urandom()), 8'h00, 7'($urandom_range(1, 127))};              // subnormal
        6: v = {1'($urandom()), 8'($urandom_range(236, 254)), 7'($urandom())};  // overflow
        default: v = {1'($urandom()), 8'($urandom_range(1, 12)), 7'($urandom())};  // flush
      endcase
    end
    return v;
  endfunction

  // INT4 fields of a group: a gend group gets a scale record, other groups random scale
  // bits that the unit must ignore
  function void i4_set(inout grp_t g, input bit gend);
    g.int4 = 1'b1;
    g.gend = gend;
    for (int r = 0; r < ACC_ROWS; r++) g.scale[r] = gend ? rand_scale() : 16'($urandom());
    g.sc_poison = gend ? ($urandom_range(0, 99) < i4_scp_pct) : 1'($urandom());
  endfunction

  // a group of (b, e) issued next cycle would follow a gend group of it directly
  function bit g_conflict(input bit b, input int unsigned e);
    return glast[b][e] == cyc;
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
                        input logic [6:0] syn, input bit drn, input int unsigned rank);
    err_evt_t    ev;
    rpt_exp_t    x;
    int unsigned k;
    ev       = '0;
    ev.valid = 1'b1;
    ev.cls   = ERR_ACC_UE;
    ev.src   = SRC_ACC;
    ev.addr  = AXI_AW'(int'(b) * E + e);
    ev.info  = {16'h0, 1'b0, syn, 8'h00};
    n_ue_exp++;
    x.ev   = ev;
    x.drn  = drn;
    x.rank = rank;
    if (!exp_err.exists(c)) begin
      exp_err[c].push_back(x);
      return;
    end
    foreach (exp_err[c][i])
      if (exp_err[c][i].rank == rank) fail("testbench: two reports of one path due in one cycle");
    k = 0;
    while (k < exp_err[c].size() && exp_err[c][k].rank < rank) k++;
    exp_err[c].insert(k, x);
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
    if (n_g.int4) begin
      model.reduce(n_prod, n_ppois, n_sv, n_row, sum, psum);
      issue_group4(1'b0, n_g.marker ? 4'b0000 : 4'b1111, sum, psum);
      return;
    end
    if (full_m[b] || closed[b]) fail($sformatf("testbench: group for closed bank %0d", b));
    if (e >= E) fail($sformatf("testbench: entry %0d out of range", e));
    n_groups++;
    if (last_act < cyc) last_act = cyc;
    if (busy_grp < cyc + 3) busy_grp = cyc + 3;  // both signed (longint)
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
      if (r.kind == RD_UE) add_err(cyc + UPD_DEC + 1, 1'(b), e, r.syndrome, 1'b0, 0);
    end
    if (n_g.pg_last) begin
      closed[b]      = 1'b1;
      full_set_at[b] = cyc + STG_W + 1;
      n_pg++;
    end
  endfunction

  // issue-time accounting of an INT4 group (fp: W4A16; mask, sum, pois: its product rows
  // and their row or quad sums)
  function void issue_group4(input bit fp, input logic [3:0] mask, input ent_data_t sum,
                             input ent_pois_t pois);
    int unsigned   b;
    int unsigned   e;
    longint        pre;
    longint        d;
    logic [CW-1:0] flip;
    rd_res_t       r;
    b   = n_g.bank;
    e   = n_g.entry;
    pre = fp ? BF_PRE : 0;
    model.b_int4[b] = 1'b1;  // every group of the pixel group is of the INT4 layer
    if (full_m[b] || closed[b]) fail($sformatf("testbench: group for closed bank %0d", b));
    if (e >= E / 2) fail($sformatf("testbench: INT4 entry %0d out of range", e));
    n_groups++;
    if (last_act < cyc + pre + 3) last_act = cyc + pre + 3;
    if (busy_grp < cyc + longint'(STG_WS) + pre - 1) busy_grp = cyc + longint'(STG_WS) + pre - 1;
    if (n_g.marker && !n_g.gend) begin
      n_markers++;
    end else begin
      d = cyc - glast[b][e];
      if (d == 1 && (n_g.gend || !i4_d1_ok))
        fail($sformatf("testbench: group of b%0d e%0d the cycle after its gend group", b, e));
      if (n_g.gend) n_gg_dist[(d >= I4DIST_MAX) ? I4DIST_MAX : d]++;
      else n_pg_dist[(d >= I4DIST_MAX) ? I4DIST_MAX : d]++;
      if (fp && n_g.gend && (cyc - i4last[b][e] == 1)) n_late++;
      flip = '0;
      if (inj_active()) begin
        if (n_g.gend && (model.p4v[b][e][0] || mask[0])) begin
          flip      = csr.inj_mask[CW-1:0];
          shot_used = !csr.inj_every;
          exp_inj[cyc+longint'(STG_WS)+pre+1] = 1'b1;
          n_inj_exp++;
          n_i4_inj++;
        end else if (!n_g.gend && mask[0]) begin
          fail("testbench: injection into an INT4 partial word is not modelled");
        end
      end
      if (trace)
        $display("I4 %0d b%0d e%0d fp%b rows %b gend %b pres %b sc %h", cyc, b, e, fp, mask,
                 n_g.gend, model.p4v[b][e], n_g.scale);
      r = model.update4(b, e, fp, mask, sum, pois, n_g.gend, n_g.scale, n_g.sc_poison, cyc,
                        flip);
      if (r.kind == RD_CE) add_ce(cyc + longint'(SUM_DEC) + pre);
      if (r.kind == RD_UE)
        add_err(cyc + longint'(SUM_DEC) + pre + 1, 1'(b), e + E / 2, r.syndrome, 1'b0, 1);
      if (n_g.gend) begin
        glast[b][e] = cyc;
        n_gend++;
        if (n_g.marker) n_null++;
      end
      i4last[b][e] = cyc;
    end
    if (n_g.pg_last) begin
      closed[b]      = 1'b1;
      full_set_at[b] = cyc + longint'(STG_WS) + pre + 1;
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
    // an INT4 bank's sums are physical entry e + E/2, the entry the report names
    if (r.kind == RD_UE)
      add_err(cyc + DRN_DEC + 1, n_drn_bank, n_drn_entry + (model.b_int4[n_drn_bank] ? E / 2 : 0),
              r.syndrome, 1'b1, 2);
    n_drains++;
    if (last_act < cyc) last_act = cyc;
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
  bit             cp_spread;       // every pass over all entries, back to back, no markers

  // post-processor side: drain every entry of a full bank, then release it
  bit             vpp_on;
  bit             vpp_active;
  bit             vpp_bank;
  bit             vpp_queue[$];    // full banks in the order they filled
  int unsigned    vpp_list[$];
  int unsigned    vpp_pct;         // percent of cycles with a drain request
  int unsigned    vpp_rel_wait;    // cycles from the last drain request to the release
  bit             vpp_fast;        // a drain request every cycle
  longint         vpp_last;

  function void engines_reset();
    cp_active  = 1'b0;
    cp_bank    = 1'b0;
    vpp_active = 1'b0;
    vpp_queue.delete();
    vpp_list.delete();
    bf_reset_state();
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
    if (cp_spread) begin
      cp_dense_pct  = 100;
      cp_same_pct   = 0;
      cp_near_pct   = 0;
      cp_marker_pct = 0;
    end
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
      cp_nent   = cp_spread ? (i4_on ? E / 2 : E) :
                  ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4)
                                              : $urandom_range(1, i4_on ? E / 2 : E);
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
    if (i4_on) begin
      bit gend;
      // the scheduler delays a group that would follow a gend group of its entry
      if (g_conflict(cp_bank, e)) return;
      gend = ($urandom_range(0, 99) < i4_gend_pct);
      if (gend && $urandom_range(0, 99) < i4_null_pct) mk = 1'b1;
      mk_group(cp_bank, e, last, mk);
      i4_set(n_g, gend);
    end else begin
      mk_group(cp_bank, e, last, mk);
    end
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
      // an INT4 bank drains its E/2 logical entries (the sums)
      t = model.b_int4[vpp_bank] ? E / 2 : E;
      for (int unsigned e = 0; e < t; e++) vpp_list.push_back(e);
      vpp_list.shuffle();
      k = $urandom_range(0, 3);
      repeat (k) vpp_list.insert($urandom_range(0, vpp_list.size()), $urandom_range(0, t - 1));
      vpp_pct      = (vpp_fast || $urandom_range(0, 2) == 0) ? 100 : $urandom_range(30, 100);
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

  // ---------------------------------------------------------------- BF16 engine
  // BF16 traffic as the dataflow chapter (Slot grouping (BF16)) and the interfaces chapter
  // give it: products are binary32 values bmul(w, x) of the C reference; Vision-inference
  // quad q of a group holds position c on INT8 slot index 16q + 4c with the quad's row tag,
  // two quads of a group have different rows; Sensor-hub issues one product per cycle on
  // slot 0 with grp.bpos = c, grp.qlast on the quad's last product, job_last and pg_last on
  // the group's last cycle only. The quad sum fadd(fadd(p0, p1), fadd(p2, p3)), an absent
  // position passing the other operand, is formed here with the C reference at build time
  // and added by the model at the group's cycle. FP32 spacing: a row of a (bank, entry) is
  // never updated in the cycle after its previous update (the engine inserts a gap, as the
  // scheduler delays the later group); it is at every distance from 2 on.
  bit             bf_on;
  bit             bf_active;
  bit             bf_bank;
  int unsigned    bf_pg_left;
  int unsigned    bf_left;
  int unsigned    bf_nent;
  int unsigned    bf_last;
  int unsigned    bf_gap;
  int unsigned    bf_dense_pct;    // percent of back-to-back groups
  int unsigned    bf_same_pct;     // percent of groups to the previous entry
  int unsigned    bf_two_pct;      // percent of two-quad groups (Vision-inference)
  int unsigned    bf_pm_pct;       // percent of present positions
  int unsigned    bf_spec_pct;     // percent of special operands
  int unsigned    bf_tiny_pct;     // percent of quads with products near 2^-126
  int unsigned    bf_cancel_pct;   // percent of quads with p1 = -p0
  int unsigned    bf_pois_pct;     // percent of quads with poisoned products
  int unsigned    bf_marker_pct;   // percent of marker groups
  int unsigned    bf_hold_pct;     // Sensor-hub: percent of quads whose last product waits
  bit             bf_one_entry;    // every group to entry 0 of the pass
  longint         rlast[2][256][ACC_ROWS];  // cycle of the last update of (bank, entry, row)
  longint         elast[2][256];
  logic [3:0]     emask_last[2][256];
  // next BF16 group's contribution (rows, quad sums, poison); Sensor-hub: on its qlast cycle
  logic [3:0]     n_bmask;
  ent_data_t      n_bsum;
  ent_pois_t      n_bpois;
  bit             bf_open;         // Sensor-hub: products of a quad held in the reduction
  bit             bf_open_q;
  // Sensor-hub product cycles of the quad being issued
  typedef struct {
    grp_t                 g;
    logic [1:0]           r;
    logic [L-1:0][31:0]   p;
    logic [L-1:0]         pp;
    // FP8 (Sensor-hub): one half of a quad, positions 2h and 2h + 1 on indices 0 and 2
    bit                   f8;
    logic [1:0]           v2;
    logic [L-1:0][31:0]   p2;
    logic [L-1:0]         pp2;
  } sq_item_t;
  sq_item_t       sq[$];
  logic [3:0]     sq_mask;
  ent_data_t      sq_sum;
  ent_pois_t      sq_pois;
  // coverage
  int unsigned    n_fdist[FDIST_MAX+1];   // row updates by distance to the row's previous one
  int unsigned    n_ed1;           // groups whose entry had other rows updated the cycle before
  int unsigned    n_partial;       // groups within 5 cycles of one with other rows, same entry
  int unsigned    n_q1, n_q2;      // one- and two-quad groups
  int unsigned    n_qnan, n_qinf, n_qzero, n_qtiny, n_qhold, n_bprod, n_open_cut;
  // FP8 (dataflow chapter, Slot grouping (FP8)): the engine above with FP8 operands, the
  // products fmul8 of the FP8 cell bench's C reference; Vision-inference groups of one to
  // four quads of different rows, quad q position c on INT8 slot index 8q + 2c;
  // Sensor-hub one cycle per half of a quad with a non-zero (positions 2h, 2h + 1 on
  // indices 0 and 2, bpos = 2h, qlast on the last half); every group carries fp8 with
  // dtype INT8 and the formats below.
  bit             f8_on;
  bit             f8_act_e5m2;
  bit             f8_wt_e5m2;
  int unsigned    n_fq[5];         // FP8 groups by quad count
  int unsigned    n_fh2;           // Sensor-hub FP8 quads of two halves

  function void bf_knobs();
    bf_dense_pct  = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(40, 95);
    bf_same_pct   = $urandom_range(20, 90);
    bf_two_pct    = $urandom_range(0, 100);
    bf_pm_pct     = $urandom_range(25, 100);
    bf_spec_pct   = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 0;
    bf_tiny_pct   = $urandom_range(0, 25);
    bf_cancel_pct = $urandom_range(0, 25);
    bf_pois_pct   = $urandom_range(0, 10);
    bf_marker_pct = $urandom_range(0, 8);
    bf_hold_pct   = $urandom_range(0, 30);
  endfunction

  function void bf_reset_state();
    bf_active = 1'b0;
    bf_bank   = 1'b0;
    bf_gap    = 0;
    bf_open   = 1'b0;
    sq.delete();
    for (int b = 0; b < 2; b++)
      for (int e = 0; e < 256; e++) begin
        elast[b][e]      = -100;
        emask_last[b][e] = '0;
        glast[b][e]      = -100;
        i4last[b][e]     = -100;
        for (int r = 0; r < ACC_ROWS; r++) rlast[b][e][r] = -100;
      end
  endfunction

  // a BF16 operand: moderate range, near-2^-63 (products near 2^-126), or special
  function logic [15:0] rand_bf(input bit tiny);
    logic [15:0] v;
    int unsigned x;
    v = 16'($urandom());
    if (tiny) v[14:7] = 8'($urandom_range(60, 67));
    else v[14:7] = 8'($urandom_range(118, 136));
    if ($urandom_range(0, 99) < bf_spec_pct) begin
      x = $urandom_range(0, 6);
      case (x)
        0: v = 16'h0000;
        1: v = 16'h8000;
        2: v = 16'h7F80;
        3: v = 16'hFF80;
        4: v = {1'($urandom()), 8'hFF, 7'($urandom_range(1, 127))};  // NaN
        5: v = {1'($urandom()), 8'h00, 7'($urandom())};              // subnormal: zero
        default: v = {1'($urandom()), 8'hFE, 7'($urandom())};        // large: overflow
      endcase
    end
    return v;
  endfunction

  // an FP8 operand of format e5m2: moderate range (|v| in [1/8, 8)), a subnormal (tiny:
  // products near 2^-18 .. 2^-32), or special (zeros, largest finite, infinity, NaN)
  function logic [7:0] rand_f8(input bit e5m2, input bit tiny);
    logic [7:0] v;
    int unsigned mw;
    int unsigned bias;
    mw   = e5m2 ? 2 : 3;
    bias = e5m2 ? 15 : 7;
    v = 8'(($urandom_range(0, 1) << 7) | ((bias + $urandom_range(0, 5) - 3) << mw) |
           $urandom_range(0, (1 << mw) - 1));
    if (tiny) v[6:0] = 7'($urandom_range(1, (1 << mw) - 1));
    if ($urandom_range(0, 99) < bf_spec_pct) begin
      case ($urandom_range(0, 4))
        0: v = {1'($urandom()), 7'h00};
        1: v = {1'($urandom()), e5m2 ? 7'h7B : 7'h7E};
        2: v = {1'($urandom()), e5m2 ? 7'h7C : 7'h7E};
        3: v = e5m2 ? {1'($urandom()), 5'h1F, 2'($urandom_range(1, 3))} :
                      {1'($urandom()), 7'h7F};
        default: v = {1'($urandom()), e5m2 ? 7'h7A : 7'h7D};
      endcase
    end
    return v;
  endfunction

  function logic [31:0] pt_add(input bit pa, input logic [31:0] a, input bit pb,
                               input logic [31:0] b);
    if (pa && pb) return ri_ref_fadd(a, b);
    return pa ? a : b;
  endfunction

  // one quad: present positions, products per position and lane, poison, quad sum
  function void build_quad(output logic [3:0] pm, output logic [3:0][L-1:0][31:0] pv,
                           output logic [3:0][L-1:0] pp, output logic [L-1:0][31:0] qs,
                           output logic [L-1:0] qp);
    bit          tiny;
    bit          cancel;
    bit          pois;
    logic [15:0] w;
    logic [15:0] x;
    logic [15:0] w0;
    logic [15:0] x0;
    logic [31:0] h0;
    logic [31:0] h1;
    pm = '0;
    for (int c = 0; c < 4; c++) pm[c] = ($urandom_range(0, 99) < bf_pm_pct);
    if (pm == '0) pm[$urandom_range(0, 3)] = 1'b1;
    tiny   = ($urandom_range(0, 99) < bf_tiny_pct);
    cancel = ($urandom_range(0, 99) < bf_cancel_pct);
    pois   = ($urandom_range(0, 99) < bf_pois_pct);
    if (cancel) pm[1:0] = 2'b11;
    for (int p = 0; p < L; p++) begin
      for (int c = 0; c < 4; c++) begin
        w = rand_bf(tiny);
        x = rand_bf(tiny);
        if (c == 0) begin
          w0 = w;
          x0 = x;
        end
        if (f8_on) begin
          w = {8'h00, rand_f8(f8_wt_e5m2, tiny)};
          x = {8'h00, rand_f8(f8_act_e5m2, tiny)};
          if (c == 0) begin
            w0 = w;
            x0 = x;
          end
          if (cancel && c == 1)
            pv[c][p] = ri_ref8_fmul8(8'(w0 ^ 16'h0080), f8_wt_e5m2, 8'(x0), f8_act_e5m2);
          else pv[c][p] = ri_ref8_fmul8(8'(w), f8_wt_e5m2, 8'(x), f8_act_e5m2);
        end
        else if (cancel && c == 1) pv[c][p] = ri_ref_bmul(w0 ^ 16'h8000, x0);  // -p0 exactly
        else pv[c][p] = ri_ref_bmul(w, x);
        pp[c][p] = pois && ($urandom_range(0, 7) == 0);
      end
      h0 = pt_add(pm[0], pv[0][p], pm[1], pv[1][p]);
      h1 = pt_add(pm[2], pv[2][p], pm[3], pv[3][p]);
      qs[p] = pt_add(pm[0] | pm[1], h0, pm[2] | pm[3], h1);
      qp[p] = 1'b0;
      for (int c = 0; c < 4; c++) qp[p] = qp[p] | (pm[c] & pp[c][p]);
      if (qs[p][30:23] == 8'hFF && qs[p][22:0] != 0) n_qnan++;
      else if (qs[p][30:0] == {8'hFF, 23'h0}) n_qinf++;
      else if (qs[p][30:0] == 0) n_qzero++;
      else if (qs[p][30:23] <= 8'd2) n_qtiny++;
    end
  endfunction

  function grp_t bf_grp(input bit b, input int unsigned e);
    grp_t g;
    g        = '0;
    g.buf_id = 1'($urandom());
    g.bank   = b;
    g.entry  = 8'(e);
    g.dtype  = DT_BF16;
    if (f8_on) begin
      g.dtype    = DT_INT8;
      g.fp8      = 1'b1;
      g.act_e5m2 = f8_act_e5m2;
      g.wt_e5m2  = f8_wt_e5m2;
    end
    return g;
  endfunction

  // Vision-inference FP8 group of nq quads with the pairwise different rows rs[0..nq-1]
  function void mk_fgroup_v(input bit b, input int unsigned e, input bit pg_last,
                            input bit marker, input int unsigned nq, input int unsigned rs[4]);
    logic [3:0]              pm;
    logic [3:0][L-1:0][31:0] pv;
    logic [3:0][L-1:0]       pp;
    logic [L-1:0][31:0]      qs;
    logic [L-1:0]            qp;
    int unsigned             idx;
    bf_clear_slots();
    n_grp        = 1'b1;
    n_g          = bf_grp(b, e);
    n_g.job_last = pg_last | 1'($urandom_range(0, 7) == 0);
    n_g.pg_last  = pg_last;
    n_g.marker   = marker;
    if (marker) return;
    for (int unsigned q = 0; q < nq; q++) begin
      build_quad(pm, pv, pp, qs, qp);
      for (int unsigned c = 0; c < 4; c++) begin
        idx = 8 * q + 2 * c;
        if (pm[c]) begin
          n_sv[idx]  = 1'b1;
          n_row[idx] = 2'(rs[q]);
          for (int p = 0; p < L; p++) begin
            n_prod[idx][p]  = pv[c][p];
            n_ppois[idx][p] = pp[c][p];
          end
        end else begin
          n_row[idx] = 2'($urandom());
          for (int p = 0; p < L; p++) begin
            n_prod[idx][p]  = $urandom();
            n_ppois[idx][p] = 1'($urandom());
          end
        end
      end
      n_bmask[rs[q]] = 1'b1;
      n_bsum[rs[q]]  = qs;
      n_bpois[rs[q]] = qp;
    end
    n_fq[nq]++;
  endfunction

  // Sensor-hub FP8 quad (one group): one cycle per half with a non-zero, to the queue sq
  function void mk_fquad_s(input bit b, input int unsigned e, input bit pg_last,
                           input bit job_last, input int unsigned r);
    logic [3:0]              pm;
    logic [3:0][L-1:0][31:0] pv;
    logic [3:0][L-1:0]       pp;
    logic [L-1:0][31:0]      qs;
    logic [L-1:0]            qp;
    sq_item_t                it;
    int unsigned             last_h;
    int unsigned             nh;
    grp_t                    g;
    build_quad(pm, pv, pp, qs, qp);
    g = bf_grp(b, e);
    nh = 0;
    for (int h = 0; h < 2; h++) if (pm[2*h] || pm[2*h+1]) last_h = h;
    for (int unsigned h = 0; h < 2; h++) begin
      if (!(pm[2*h] || pm[2*h+1])) continue;
      nh++;
      it.g      = g;
      it.g.bpos = 2'(2 * h);
      it.r      = 2'(r);
      it.f8     = 1'b1;
      it.v2     = {pm[2*h+1], pm[2*h]};
      if (h == last_h) begin
        it.g.qlast    = 1'b1;
        it.g.pg_last  = pg_last;
        it.g.job_last = job_last;
      end
      for (int p = 0; p < L; p++) begin
        it.p[p]   = pm[2*h] ? pv[2*h][p] : 32'($urandom());
        it.pp[p]  = pm[2*h] ? pp[2*h][p] : 1'($urandom());
        it.p2[p]  = pm[2*h+1] ? pv[2*h+1][p] : 32'($urandom());
        it.pp2[p] = pm[2*h+1] ? pp[2*h+1][p] : 1'($urandom());
      end
      sq.push_back(it);
    end
    sq_mask    = '0;
    sq_sum     = '0;
    sq_pois    = '0;
    sq_mask[r] = 1'b1;
    sq_sum[r]  = qs;
    sq_pois[r] = qp;
    n_fq[1]++;
    if (nh == 2) n_fh2++;
  endfunction

  // clears the next cycle's slot signals: indices that carry no BF16 slot are zero
  function void bf_clear_slots();
    n_sv    = '0;
    n_row   = '0;
    n_ppois = '0;
    for (int unsigned s = 0; s < S; s++)
      for (int unsigned p = 0; p < L; p++) n_prod[s][p] = '0;
    n_bmask = '0;
    n_bsum  = '0;
    n_bpois = '0;
  endfunction

  // a row of 'mask' of (b, e) updated in cycle t would follow its previous update directly
  function bit bf_conflict(input bit b, input int unsigned e, input logic [3:0] mask,
                           input longint t);
    for (int r = 0; r < ACC_ROWS; r++)
      if (mask[r] && rlast[b][e][r] == t - 1) return 1'b1;
    return 1'b0;
  endfunction

  // Vision-inference group of nq quads with rows r0, r1 (r1 != r0)
  function void mk_bgroup_v(input bit b, input int unsigned e, input bit pg_last,
                            input bit marker, input int unsigned nq, input int unsigned r0,
                            input int unsigned r1);
    logic [3:0]              pm;
    logic [3:0][L-1:0][31:0] pv;
    logic [3:0][L-1:0]       pp;
    logic [L-1:0][31:0]      qs;
    logic [L-1:0]            qp;
    int unsigned             r;
    int unsigned             idx;
    bf_clear_slots();
    n_grp        = 1'b1;
    n_g          = bf_grp(b, e);
    n_g.job_last = pg_last | 1'($urandom_range(0, 7) == 0);
    n_g.pg_last  = pg_last;
    n_g.marker   = marker;
    if (marker) return;
    for (int unsigned q = 0; q < nq; q++) begin
      r = (q == 0) ? r0 : r1;
      build_quad(pm, pv, pp, qs, qp);
      for (int unsigned c = 0; c < 4; c++) begin
        idx = 16 * q + 4 * c;
        if (pm[c]) begin
          n_sv[idx]  = 1'b1;
          n_row[idx] = 2'(r);
          for (int p = 0; p < L; p++) begin
            n_prod[idx][p]  = pv[c][p];
            n_ppois[idx][p] = pp[c][p];
          end
        end else begin
          // an idle position: its index carries no valid slot; its values must be ignored
          n_row[idx] = 2'($urandom());
          for (int p = 0; p < L; p++) begin
            n_prod[idx][p]  = $urandom();
            n_ppois[idx][p] = 1'($urandom());
          end
        end
      end
      n_bmask[r] = 1'b1;
      n_bsum[r]  = qs;
      n_bpois[r] = qp;
    end
    if (nq == 2) n_q2++;
    else n_q1++;
  endfunction

  // Sensor-hub quad (one group): its product cycles go to the queue sq
  function void mk_bquad_s(input bit b, input int unsigned e, input bit pg_last,
                           input bit job_last, input int unsigned r);
    logic [3:0]              pm;
    logic [3:0][L-1:0][31:0] pv;
    logic [3:0][L-1:0]       pp;
    logic [L-1:0][31:0]      qs;
    logic [L-1:0]            qp;
    sq_item_t                it;
    int unsigned             last_c;
    grp_t                    g;
    build_quad(pm, pv, pp, qs, qp);
    g = bf_grp(b, e);
    for (int c = 0; c < 4; c++) if (pm[c]) last_c = c;
    for (int unsigned c = 0; c < 4; c++) begin
      if (pm[c]) begin
        it.g      = g;
        it.g.bpos = 2'(c);
        it.r      = 2'(r);
        if (c == last_c) begin
          it.g.qlast    = 1'b1;
          it.g.pg_last  = pg_last;
          it.g.job_last = job_last;
        end
        for (int p = 0; p < L; p++) begin
          it.p[p]  = pv[c][p];
          it.pp[p] = pp[c][p];
        end
        sq.push_back(it);
      end
    end
    sq_mask    = '0;
    sq_sum     = '0;
    sq_pois    = '0;
    sq_mask[r] = 1'b1;
    sq_sum[r]  = qs;
    sq_pois[r] = qp;
    n_q1++;
  endfunction

  // the next Sensor-hub product cycle, unless the quad's last product must wait
  function void bf_pop_s();
    sq_item_t it;
    it = sq[0];
    if (it.g.qlast) begin
      if (bf_conflict(it.g.bank, it.g.entry, sq_mask, cyc + 1)) return;
      if (it.g.int4 && g_conflict(it.g.bank, it.g.entry)) return;
      if ($urandom_range(0, 99) < bf_hold_pct) begin
        n_qhold++;
        return;
      end
    end
    void'(sq.pop_front());
    bf_clear_slots();
    n_grp       = 1'b1;
    n_g         = it.g;
    n_sv[0]     = it.f8 ? it.v2[0] : 1'b1;
    n_row[0]    = it.r;
    for (int p = 0; p < L; p++) begin
      n_prod[0][p]  = it.p[p];
      n_ppois[0][p] = it.pp[p];
    end
    if (it.f8) begin
      n_sv[2]  = it.v2[1];
      n_row[2] = it.r;
      for (int p = 0; p < L; p++) begin
        n_prod[2][p]  = it.p2[p];
        n_ppois[2][p] = it.pp2[p];
      end
    end
    if (it.g.qlast) begin
      n_bmask = sq_mask;
      n_bsum  = sq_sum;
      n_bpois = sq_pois;
    end
  endfunction

  function void bf_step();
    int unsigned e;
    int unsigned nq;
    int unsigned r0;
    int unsigned r1;
    bit          last;
    bit          mk;
    bit          gend;
    logic [3:0]  m;
    if (!bf_on || n_grp) return;
    if (sq.size() != 0) begin
      bf_pop_s();
      return;
    end
    if (!bf_active) begin
      if (bf_pg_left == 0 || !bank_free_next(bf_bank)) return;
      bf_active = 1'b1;
      bf_nent   = bf_one_entry ? 1 : ($urandom_range(0, 1) == 0) ? $urandom_range(1, 3)
                                                 : $urandom_range(1, i4_on ? E / 2 : E);
      bf_left   = $urandom_range(2, 4 * bf_nent + 12);
      bf_last   = $urandom_range(0, bf_nent - 1);
      bf_gap    = 0;
      bf_knobs();
    end
    if (bf_gap != 0) begin
      bf_gap--;
      return;
    end
    e    = ($urandom_range(0, 99) < bf_same_pct) ? bf_last : $urandom_range(0, bf_nent - 1);
    last = (bf_left == 1);
    mk   = ($urandom_range(0, 99) < bf_marker_pct);
    nq   = (!SENSOR && $urandom_range(0, 99) < bf_two_pct) ? 2 : 1;
    r0   = $urandom_range(0, 3);
    do r1 = $urandom_range(0, 3); while (r1 == r0);
    m    = '0;
    m[r0] = 1'b1;
    if (nq == 2) m[r1] = 1'b1;
    if (!f8_on && !mk && bf_conflict(bf_bank, e, m, cyc + 1)) begin
      // the scheduler delays the group; half the time another choice is made next cycle
      if (SENSOR || $urandom_range(0, 1) == 0) return;
      // or rows of the entry that the previous cycle did not update
      do begin
        r0 = $urandom_range(0, 3);
        do r1 = $urandom_range(0, 3); while (r1 == r0);
        m     = '0;
        m[r0] = 1'b1;
        if (nq == 2) m[r1] = 1'b1;
      end while (bf_conflict(bf_bank, e, m, cyc + 1));
    end
    if (i4_on) begin
      if (g_conflict(bf_bank, e)) return;
      gend = ($urandom_range(0, 99) < i4_gend_pct);
      if (gend && $urandom_range(0, 99) < i4_null_pct) mk = 1'b1;
    end
    if (f8_on) begin
      int unsigned rs[4];
      int unsigned nf;
      logic [3:0]  fm;
      // up to four quads of pairwise different rows (one at Sensor-hub); a group that
      // would update a row in the cycle after its previous update waits, as the scheduler
      // delays it
      nf = SENSOR ? 1 : $urandom_range(1, 4);
      rs = '{0, 1, 2, 3};
      for (int unsigned q = 3; q > 0; q--) begin
        int unsigned k;
        int unsigned t;
        k = $urandom_range(0, q);
        t = rs[q];
        rs[q] = rs[k];
        rs[k] = t;
      end
      fm = '0;
      for (int unsigned q = 0; q < nf; q++) fm[rs[q]] = 1'b1;
      if (!mk && bf_conflict(bf_bank, e, fm, cyc + 1)) return;
      if (SENSOR) begin
        if (mk) begin
          bf_clear_slots();
          n_grp        = 1'b1;
          n_g          = bf_grp(bf_bank, e);
          n_g.marker   = 1'b1;
          n_g.pg_last  = last;
          n_g.job_last = last;
        end else begin
          mk_fquad_s(bf_bank, e, last, last | 1'($urandom_range(0, 7) == 0), rs[0]);
          bf_pop_s();
        end
      end else mk_fgroup_v(bf_bank, e, last, mk, nf, rs);
    end else if (SENSOR) begin
      if (mk) begin
        bf_clear_slots();
        n_grp        = 1'b1;
        n_g          = bf_grp(bf_bank, e);
        n_g.marker   = 1'b1;
        n_g.pg_last  = last;
        n_g.job_last = last;
        if (i4_on) i4_set(n_g, gend);
      end else begin
        mk_bquad_s(bf_bank, e, last, last | 1'($urandom_range(0, 7) == 0), r0);
        if (i4_on) foreach (sq[i]) i4_set(sq[i].g, gend && sq[i].g.qlast);
        bf_pop_s();
      end
    end else begin
      mk_bgroup_v(bf_bank, e, last, mk, nq, r0, r1);
      if (i4_on) i4_set(n_g, gend);
    end
    if (!mk) bf_last = e;
    bf_left--;
    if (bf_left == 0) begin
      bf_active = 1'b0;
      bf_bank   = !bf_bank;
      bf_pg_left--;
    end
    if ($urandom_range(0, 99) >= bf_dense_pct)
      bf_gap = ($urandom_range(0, 3) == 0) ? $urandom_range(4, 8) : $urandom_range(1, 3);
  endfunction

  // issue-time accounting of a BF16 cycle (a group, a marker or a held product)
  function void issue_bgroup();
    int unsigned b;
    int unsigned e;
    longint      d;
    b = n_g.bank;
    e = n_g.entry;
    if (full_m[b] || closed[b]) fail($sformatf("testbench: group for closed bank %0d", b));
    if (e >= E) fail($sformatf("testbench: entry %0d out of range", e));
    if (last_act < cyc) last_act = cyc;
    if (busy_grp < cyc + STG_WF - 1) busy_grp = cyc + STG_WF - 1;
    if (n_g.int4 && !(SENSOR && !n_g.marker && !n_g.qlast)) begin
      bf_open = 1'b0;
      if (SENSOR && !n_g.marker) n_bprod++;
      if (!n_g.marker) begin
        for (int r = 0; r < ACC_ROWS; r++) begin
          if (n_bmask[r]) begin
            d = cyc - rlast[b][e][r];
            if (d == 1) fail($sformatf("testbench: FP32 spacing broken, b%0d e%0d row %0d", b, e, r));
            n_fdist[(d >= FDIST_MAX) ? FDIST_MAX : d]++;
            rlast[b][e][r] = cyc;
          end
        end
      end
      issue_group4(1'b1, n_g.marker ? 4'b0000 : n_bmask, n_bsum, n_bpois);
      return;
    end
    if (SENSOR && !n_g.marker && !n_g.qlast) begin
      bf_open = 1'b1;
      n_bprod++;
      return;
    end
    if (SENSOR && !n_g.marker) n_bprod++;
    bf_open = 1'b0;
    n_groups++;
    if (n_g.marker) begin
      n_markers++;
    end else begin
      for (int r = 0; r < ACC_ROWS; r++) begin
        if (n_bmask[r]) begin
          d = cyc - rlast[b][e][r];
          if (d == 1) fail($sformatf("testbench: FP32 spacing broken, b%0d e%0d row %0d", b, e, r));
          n_fdist[(d >= FDIST_MAX) ? FDIST_MAX : d]++;
          rlast[b][e][r] = cyc;
        end
      end
      if (cyc - elast[b][e] == 1) n_ed1++;
      if (cyc - elast[b][e] <= 5 && emask_last[b][e] != n_bmask) n_partial++;
      elast[b][e]      = cyc;
      emask_last[b][e] = n_bmask;
      if (trace)
        $display("F %0d b%0d e%0d rows %b sum r0l0 %h", cyc, b, e, n_bmask, n_bsum[0][0]);
      model.update_fp(b, e, n_bmask, n_bsum, n_bpois);
    end
    if (n_g.pg_last) begin
      closed[b]      = 1'b1;
      full_set_at[b] = cyc + STG_WF + 1;
      n_pg++;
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
    bf_open_q  = bf_open;
    if (n_rst || n_flush) bf_open = 1'b0;
    if (n_rst) begin
      model.reset_all();
      drop_after(cyc - 1);
      err_pend.delete();
      hold_run    = 0;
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
    if (n_grp && (n_g.dtype == DT_BF16 || n_g.fp8)) issue_bgroup();
    else if (n_grp) issue_group();
    if (n_drn) issue_drain();
    if (n_rel) issue_release();
  endfunction

  function void check();
    drn_exp_t x;
    err_evt_t ev;
    bit       quiet;
    bit       rpt_now;  // a report is due on o_err this cycle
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
    // uncorrectable reports: the reports due now join the reference queue, whose head
    // must leave on o_err now
    if (vif.err.valid === 1'b1) n_err_seen++;
    if (exp_err.exists(cyc)) begin
      foreach (exp_err[cyc][i]) begin
        if (err_pend.size() != 0 || i != 0) begin
          n_err_queued++;
          if (exp_err[cyc][i].rank == 1) n_err_q_fold++;
          if (exp_err[cyc][i].rank == 2) n_err_q_drn++;
        end
        err_pend.push_back(exp_err[cyc][i]);
      end
      exp_err.delete(cyc);
      if (err_pend.size() > err_pend_max) err_pend_max = err_pend.size();
    end
    rpt_now = (err_pend.size() != 0);
    if (err_pend.size() != 0) begin
      rpt_exp_t x;
      x = err_pend.pop_front();
      ev = x.ev;
      if (vif.err.valid !== 1'b1)
        fail($sformatf("missing ERR_ACC_UE report, addr %0d", ev.addr));
      else if (vif.err.cls !== ev.cls || vif.err.src !== ev.src || vif.err.addr !== ev.addr ||
               vif.err.info !== ev.info)
        fail($sformatf("o_err cls %0d src %0d addr %0d info %h, expected %0d %0d %0d %h",
                       vif.err.cls, vif.err.src, vif.err.addr, vif.err.info, ev.cls, ev.src,
                       ev.addr, ev.info));
      else if (vif.err_drain !== x.drn)
        fail($sformatf("o_err_drain %b for a report of the %s path, addr %0d", vif.err_drain,
                       x.drn ? "drain" : "update", ev.addr));
    end else if (vif.err.valid !== 1'b0) begin
      fail($sformatf("unexpected o_err cls %0d addr %0d info %h", vif.err.cls, vif.err.addr,
                     vif.err.info));
    end
    if (vif.err.valid !== 1'b1 && vif.err_drain !== 1'b0) fail("o_err_drain without a report");
    // report-queue hold
    if (vif.err_hold === 1'b1) begin
      hold_run++;
      n_hold_cyc++;
    end else begin
      if (vif.err_hold !== 1'b0) fail("X on the report-queue hold");
      hold_run = 0;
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
    quiet = (cyc - last_act >= longint'(IDLE_QUIET)) && !n_grp && !n_drn && !n_flush &&
            !bf_open_q && !rpt_now && (err_pend.size() == 0);
    // a report queued or on o_err keeps both idles low
    if ((rpt_now || err_pend.size() != 0) && vif.idle !== 1'b0)
      fail("o_idle high with a report queued or on o_err");
    if ((rpt_now || err_pend.size() != 0) && vif.upd_idle !== 1'b0)
      fail("o_upd_idle high with a report queued or on o_err");
    if (cyc <= busy_grp_q && vif.idle !== 1'b0) fail("o_idle high with a group in flight");
    if (cyc <= busy_grp_q && vif.upd_idle !== 1'b0)
      fail("o_upd_idle high with a group in flight");
    if (bf_open_q && vif.upd_idle !== 1'b0) fail("o_upd_idle high with a held product");
    if (cyc <= busy_drn_q && vif.idle !== 1'b0) fail("o_idle high with a drain in flight");
    if (bf_open_q && vif.idle !== 1'b0) fail("o_idle high with a held Sensor-hub product");
    if (quiet && vif.idle !== 1'b1) fail("o_idle low with nothing in flight");
    if (quiet && vif.upd_idle !== 1'b1) fail("o_upd_idle low with nothing in flight");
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
    if (!both_ok && n_grp && !n_g.marker && n_drn && !n_rst && !n_flush &&
        model.update_ue(n_g.bank, n_g.entry, cyc + 1) &&
        model.drain_ue(n_drn_bank, n_drn_entry)) begin
      n_drn = 1'b0;
      vpp_list.push_front(n_drn_entry);
      n_postponed++;
    end
  endfunction

  // A group waits while the report-queue hold has been up for hold_lim cycles (the issuer's
  // reaction; the unit needs it within six); drains, releases and other stimulus go on.
  task tick();
    while (n_grp && !n_rst && !n_flush && hold_run >= hold_lim) begin
      n_grp = 1'b0;
      n_held++;
      tick_one();
      n_grp = 1'b1;
      vpp_step();
    end
    tick_one();
  endtask

  task tick_one();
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
    bf_step();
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
           (bf_on && (bf_pg_left != 0 || bf_active || sq.size() != 0)) ||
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
    $display("  reports queued %0d (fold %0d, drain %0d), queue up to %0d, hold %0d cycles,",
             n_err_queued, n_err_q_fold, n_err_q_drn, err_pend_max, n_hold_cyc,
             " groups held %0d cycles (reaction %0d)", n_held, hold_lim);
  endfunction

  function void finish_test();
    if (exp_drn.size() != 0) fail($sformatf("%0d drain responses never seen", exp_drn.size()));
    if (exp_err.size() != 0 || err_pend.size() != 0)
      fail($sformatf("%0d error reports never seen", exp_err.size() + err_pend.size()));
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
    both_ok        = 1'b0;
    hold_lim       = $urandom_range(1, 6);
    hold_run       = 0;
    {n_hold_cyc, n_held, err_pend_max, n_err_queued, n_err_q_fold, n_err_q_drn} = '0;
    cp_spread      = 1'b0;
    vpp_fast       = 1'b0;
    full_m         = '{1'b0, 1'b0};
    closed         = '{1'b0, 1'b0};
    full_set_at    = '{-1, -1};
    full_clr_at    = '{-1, -1};
    cp_on          = 1'b0;
    vpp_on         = 1'b1;
    cp_pg_left     = 0;
    bf_on          = 1'b0;
    f8_on          = 1'b0;
    f8_act_e5m2    = 1'b0;
    f8_wt_e5m2     = 1'b0;
    n_fq           = '{default: 0};
    n_fh2          = 0;
    bf_pg_left     = 0;
    bf_one_entry   = 1'b0;
    n_fdist        = '{default: 0};
    n_pg_dist      = '{default: 0};
    n_gg_dist      = '{default: 0};
    {n_gend, n_null, n_scale_spec, n_late, n_i4_inj} = '0;
    i4_on          = 1'b0;
    i4_d1_ok       = 1'b0;
    i4_gend_pct    = 30;
    i4_null_pct    = 10;
    i4_spec_pct    = 5;
    i4_scp_pct     = 5;
    {n_ed1, n_partial, n_q1, n_q2, n_qnan, n_qinf, n_qzero, n_qtiny, n_qhold} = '0;
    {n_bprod, n_open_cut} = '0;
    cp_knobs();
    bf_knobs();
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
