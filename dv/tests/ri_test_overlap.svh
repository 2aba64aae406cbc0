// ri_test_overlap: command overlap (formats chapter, Command overlap: a resident compute
// command with wait_prev = 0 after a resident compute command may start its slot groups
// while the earlier command's last bank drains; wait_prev = 1 waits for the earlier
// command's record). Operands are loaded by DMA commands first; the compute commands are
// then submitted together, their outputs stored afterwards and compared with the model,
// which runs the commands in order and flags stimulus that clears wait_prev on a command
// reading an earlier command's output. MAC issue cycles come from the probe p_mac_valid
// (one cycle per slot group issued), record hand-overs from p_rec_take/p_rec_tag; the
// issue cycles are split between the two commands by the model's slot-group count of the
// first (the total must equal the model's count of both, else the test fails).
//   +PART=perf (Vision-inference, perf_overlap_v): two independent 1x1 INT8 convolutions,
//     then an INT8 one followed by a BF16 one, wait_prev = 0 on the second of each pair:
//     the MAC array idles at most 64 cycles from the first command's last slot group to
//     the second's first (asserted, printed), and the overlap happened: the second's first
//     group issues before the first command's record is handed to the writer.
//   +PART=dep (overlap_dep_v/_s): the second command reads the first's output with
//     wait_prev = 1 (INT8 to INT8, and INT8 operands with BF16 output to a BF16 command):
//     every slot group of the second issues after the first's record is handed over;
//     outputs against the model. The model's hazard flag is checked on the same pair with
//     wait_prev cleared (it must flag it).
//   +PART=rand (overlap_rand_v/_s): +LAYERS resident commands, INT8 or BF16 operands and
//     output, each either independent (own input, wait_prev = 0) or reading the previous
//     command's output (wait_prev = 1), against the model.
class ri_test_overlap extends ri_test_base;
  localparam int IDLE_LIMIT = 64;
  string part = "rand";
  int    nlayers = 6;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
    void'($value$plusargs("LAYERS=%d", nlayers));
    if (part == "perf") begin
      random_bus = 0;
      max_cycles = 2000000;
    end
  endfunction

  // A resident convolution (1x1, or 3x3 with one pixel of padding), packed HWC pitches.
  function ri_layer conv(int h, int w, int c, int m, int k, bit dt, bit of);
    ri_layer l = new();
    l.mode = MODE_CONV;
    l.dtype = dt;
    l.out_fmt = of;
    l.kh = k;
    l.kw = k;
    l.pad_top = (k == 3) ? 1 : 0;
    l.pad_left = l.pad_top;
    l.in_h = h;
    l.in_w = w;
    l.in_c = c;
    l.out_h = h;
    l.out_w = w;
    l.out_c = m;
    l.in_pix_pitch = l.cp() * l.ein();
    l.in_row_pitch = l.in_pix_pitch * w;
    l.out_pix_pitch = m * l.eout();
    l.out_row_pitch = l.out_pix_pitch * w;
    if (dt == DT_BF16) l.pad_value = 0;
    return l;
  endfunction

  // Generates and loads the weights, parameters and output region of l and, unless
  // in_base >= 0 names the previous command's output, its input; returns the command's
  // descriptor (not queued).
  function bit [DESC_BITS-1:0] place(ri_layer l, int in_base = -1);
    ri_wmat       w;
    byte unsigned act[];
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned outi[];
    byte unsigned guard[];
    int           tiles;
    int           vbytes;
    int           out_n = l.out_h * l.out_row_pitch;
    real          mag = feat_mag(l);
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, 0, ri_gen_wmat::SP_RAND50,
                         l.dtype, 0);
    ri_bbcsr::encode(w, 0, img, tiles, vbytes, 0);
    if (l.dtype == DT_INT8 && l.out_fmt == 0) ri_gen_params::gen(l.out_c, l.kdim(), par);
    else ri_gen_params::gen_fp(l.out_c, l.dtype, l.out_fmt, mag, par);
    if (in_base < 0) begin
      act = new[l.in_h * l.in_row_pitch];
      foreach (act[i]) act[i] = 8'($urandom);
      if (l.dtype == DT_BF16) fill_bf16(act, 0);
      l.in_base = spm_alloc(act.size());
      load_blob(l.in_base, act);
    end else l.in_base = in_base;
    l.wt_base = spm_alloc(img.size());
    l.param_base = spm_alloc(par.size());
    l.out_base = spm_alloc(out_n);
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    l.tag = tag_next++;
    load_blob(l.wt_base, img);
    load_blob(l.param_base, par);
    outi = new[out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    if (l.out_fmt) fill_bf16(outi, 0);
    load_blob(l.out_base, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    ri_log::info($sformatf("overlap layer tag %04h wait_prev %0d %s", l.tag, l.wait_prev,
                           l.sprint()));
    return l.to_bits();
  endfunction

  // The layer reading l's output as its input (same pixels, in_c = l.out_c).
  function ri_layer next_of(ri_layer l, int m, int k, bit of);
    ri_layer n = conv(l.out_h, l.out_w, l.out_c, m, k, l.out_fmt, of);
    n.in_pix_pitch = l.out_pix_pitch;
    n.in_row_pitch = l.out_row_pitch;
    return n;
  endfunction

  // Submits the pending compute commands, waits, and returns the MAC issue cycles seen.
  task run_cmds();
    env.prb.clear();
    env.prb.log_dense = 1;
    submit();
    wait_done();
    env.prb.log_dense = 0;
  endtask

  function int groups_of(int tag);
    foreach (env.model.exp_cpl[k])
      if (env.model.exp_cpl[k].rec.tag == 16'(tag)) begin
        int cmd = env.model.exp_cpl[k].cmd;
        if (env.model.cmd_groups.exists(cmd)) return env.model.cmd_groups[cmd];
      end
    ri_log::error($sformatf("overlap: no slot-group count for tag %04h", tag));
    return 0;
  endfunction

  // Splits the MAC issue cycles of a pair: last group of a, first group of b.
  function bit split(string what, ri_layer a, ri_layer b, output longint t_last_a,
                     output longint t_first_b);
    int na = groups_of(a.tag);
    int nb = groups_of(b.tag);
    t_last_a = -1;
    t_first_b = -1;
    // Sensor-hub issues a BF16 quad over as many cycles as it has non-zeros: there a BF16
    // second command has at least nb issue cycles (the first command of a pair is INT8)
    if (b.dtype == DT_BF16 && CFG.NUM_SLOTS < 32 && env.prb.mac_t.size() >= na + nb)
      ri_log::info($sformatf("%s: %0d MAC issue cycles for %0d + %0d slot groups (BF16 quads %s",
                             what, env.prb.mac_t.size(), na, nb, "over several cycles)"));
    else if (env.prb.mac_t.size() != na + nb) begin
      ri_log::error($sformatf("%s: %0d MAC issue cycles, the model has %0d + %0d slot groups",
                              what, env.prb.mac_t.size(), na, nb));
      return 0;
    end
    if (na == 0 || nb == 0) begin
      ri_log::error({what, ": a command without slot groups"});
      return 0;
    end
    t_last_a = env.prb.mac_t[na - 1];
    t_first_b = env.prb.mac_t[na];
    return 1;
  endfunction

  task pair_perf(string what, bit dt2);
    ri_layer a = conv(8, 8, 64, 64, 1, DT_INT8, 0);
    ri_layer b = conv(8, 8, 64, 64, 1, dt2, dt2);
    bit [DESC_BITS-1:0] da;
    bit [DESC_BITS-1:0] db;
    longint t_la;
    longint t_fb;
    longint t_rec_a;
    b.wait_prev = 0;
    spm_next = 0;
    da = place(a);
    db = place(b);
    submit(0);
    wait_done();
    add(da);
    add(db);
    run_cmds();
    t_rec_a = env.prb.rec_time(a.tag);
    if (split(what, a, b, t_la, t_fb)) begin
      longint idle = t_fb - t_la - 1;
      $display("PERF overlap_%s idle=%0d target<=%0d (last group %0d, %s %0d, %s %0d)", what,
               idle, IDLE_LIMIT, t_la, "next first group", t_fb, "first record handed over",
               t_rec_a);
      if (idle > IDLE_LIMIT)
        ri_log::error($sformatf("overlap %s: MAC array idle %0d cycles between the commands, %s",
                                what, idle, "limit 64"));
      if (t_rec_a < 0) ri_log::error({what, ": the first command's record was not seen"});
      else if (t_fb >= t_rec_a)
        ri_log::error($sformatf({"overlap %s: race not seen: the second command's first group ",
                                 "(%0d) issued after the first's record (%0d)"}, what, t_fb,
                                t_rec_a));
    end
    store_blob(a.out_base, a.out_h * a.out_row_pitch);
    store_blob(b.out_base, b.out_h * b.out_row_pitch);
    submit();
    wait_done();
  endtask

  task pair_dep(string what, bit of1);
    int c = (WBY == 32) ? 32 : 8;
    ri_layer a = conv(4, 4, c, c, 1, DT_INT8, of1);
    ri_layer b;
    bit [DESC_BITS-1:0] da;
    bit [DESC_BITS-1:0] db;
    longint t_la;
    longint t_fb;
    longint t_rec_a;
    spm_next = 0;
    da = place(a);
    b = next_of(a, c, 3, 0);
    db = place(b, a.out_base);
    // the model must flag the same pair with wait_prev cleared
    begin
      ri_ref_model m2 = new(CFG, env.mem, env.errs);
      ri_layer bn = new();
      bn.from_bits(db);
      bn.wait_prev = 0;
      m2.ovl_report = 0;
      m2.ovl_step(a, 0);
      m2.ovl_step(bn, 1);
      if (m2.n_ovl_err != 1)
        ri_log::error($sformatf("%s: the model flagged %0d hazards with wait_prev = 0, not 1",
                                what, m2.n_ovl_err));
    end
    submit(0);
    wait_done();
    add(da);
    add(db);
    run_cmds();
    t_rec_a = env.prb.rec_time(a.tag);
    if (split(what, a, b, t_la, t_fb)) begin
      ri_log::info($sformatf("%s: first record handed over %0d, second command's first group %0d",
                             what, t_rec_a, t_fb));
      if (t_rec_a < 0) ri_log::error({what, ": the first command's record was not seen"});
      else if (t_fb <= t_rec_a)
        ri_log::error($sformatf("%s: wait_prev = 1, but the second command issued at %0d, %s %0d",
                                what, t_fb, "before the first's record was handed over at",
                                t_rec_a));
    end
    store_blob(a.out_base, a.out_h * a.out_row_pitch);
    store_blob(b.out_base, b.out_h * b.out_row_pitch);
    submit();
    wait_done();
  endtask

  task rand_mix();
    ri_layer prev = null;
    ri_layer ls[$];
    bit [DESC_BITS-1:0] ds[$];
    int ndep = 0;
    int nind = 0;
    int hw = (WBY == 32) ? 6 : 3;
    int mc = (WBY == 32) ? 8 : 3;  // channels in units of 4
    spm_next = 0;
    for (int i = 0; i < nlayers; i++) begin
      ri_layer l;
      int k = $urandom_range(1) ? 3 : 1;
      int m = 4 * $urandom_range(mc, 1);
      bit of = $urandom_range(1);
      if (prev != null && $urandom_range(1)) begin
        l = next_of(prev, m, k, of);
        l.wait_prev = 1;
        ds.push_back(place(l, prev.out_base));
        ndep++;
      end else begin
        l = conv($urandom_range(hw, 2), $urandom_range(hw, 2), 4 * $urandom_range(mc, 1), m, k,
                 $urandom_range(1), of);
        l.wait_prev = 0;
        ds.push_back(place(l));
        nind++;
      end
      ls.push_back(l);
      prev = l;
      // the loads of each layer alone: the ring has 16 slots
      submit(0);
      wait_done();
    end
    foreach (ds[i]) add(ds[i]);
    run_cmds();
    foreach (ls[i]) store_blob(ls[i].out_base, ls[i].out_h * ls[i].out_row_pitch);
    submit();
    wait_done();
    ri_log::info($sformatf("overlap_rand: %0d independent (wait_prev 0), %0d dependent (1)",
                           nind, ndep));
    if (ndep == 0 || nind < 2)
      ri_log::error("overlap_rand: the mix lacks dependent or overlapping commands");
  endtask

  virtual task body();
    case (part)
      "perf": begin
        env.acfg.ideal();
        if (CFG.NUM_LANES != 16) ri_log::error("overlap perf test runs on Vision-inference only");
        pair_perf("int8_int8", DT_INT8);
        pair_perf("int8_bf16", DT_BF16);
      end
      "dep": begin
        pair_dep("int8_to_int8", 0);
        pair_dep("bf16out_to_bf16", 1);
      end
      "rand": rand_mix();
      default: ri_log::error({"unknown +PART=", part});
    endcase
  endtask
endclass
