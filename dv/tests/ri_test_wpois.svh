// ri_test_wpois: weight poison per value (compute dataflow chapter, Poison: a 64-bit
// scratchpad lane marked poisoned poisons every weight value taken from it, and a product
// is poisoned when either operand is; requirements, reliability: one poison bit per 64
// data bits, following the data). Each case is a resident matrix multiply whose weight
// image (data formats chapter, Weight image and INT4 weights) is placed so that a 64-bit
// sub-word boundary of the scratchpad falls inside the values of a stored tile. After
// the image is loaded, each chosen value sub-word is loaded again with its own bytes
// under a single-shot scratchpad injection of two check bits (errors chapter, Error
// injection, target 1: the first written sub-word of the next requester write), so it is
// stored uncorrectable with its data intact. The weight stream decoder's first read of
// it reports SPM_UE, a data error, and the command continues (scratchpad chapter, Error
// reports); the word returns poisoned, and only the products of the values taken from
// that sub-word are poisoned. +PART= selects the cases:
//   rows      INT8, 7 output channels, 4 x 2 pixels, INT8 activations and output; the only
//             stored tile in block row 1, tile row 0 (channel 4, stored first: four
//             values) in one sub-word, row 1 (channel 5, four values) in the next, which
//             is made uncorrectable. Expected: POISONED, SPM_UE, the outputs of channel 5
//             poisoned and no other, poison_count 8: every pixel's seven output bytes are
//             written by the post-processor as one write or two (split at a scratchpad
//             word), and its channel-5 byte lies in one 64-bit lane of one of them, so
//             each of the 8 pixels adds one poisoned lane (data formats chapter,
//             completion record: a lane written by two writes counts twice).
//   bf16      BF16 weights, activations and output: tiles of two-byte values spanning
//             several sub-words, one sub-word inside a dense tile poisoned (parts of two
//             tile rows)
//   int4      INT4 weights, W4A8 then W4A16: the nibbles of a tile's later bytes in the
//             poisoned sub-word, its earlier bytes clean
//   straddle  a tile shifted by a tile of odd byte count before it, so a sub-word boundary
//             falls in the middle of a tile row; INT8 with the sub-word before the boundary
//             poisoned, BF16 with the one after it
//   multi     eight tiles over four block rows, three poisoned value sub-words
//   rand      +N random cases: element type, shape, sparsity, image offset, one to three
//             poisoned value sub-words, at least one tile with clean and poisoned values
// Expected values: the test derives from the specification which outputs are poisoned (a
// channel's outputs are poisoned in every pixel when one of its stored values has a byte
// in a poisoned sub-word; the activations, parameters and scales are clean) and the
// record's poison_count (per post-processor write of a pixel's channels, split at
// scratchpad words, the 64-bit lanes holding a poisoned element), requires the reference
// model to predict the same, with status POISONED, class SPM_UE and the first-error
// capture SPM_UE from SPM, and compares the written record's poison_count with it; the
// scoreboard compares every stored byte, its WPOISON and every record with the model.
// Output lanes are 64 bits, so a case must also be one whose outputs tell poison per
// value from poison per tile: a decoder keeping one poison bit per tile would poison
// another set of output lanes or give another poison_count (the test computes both and
// draws the output pixel pitch and base, except in the rows case, until they differ).
// The case is asserted to have happened: the model's decode of the image after the
// command has a tile with both clean and poisoned values, and a probe on the decoder's
// three scratchpad ports counts responses that carried a poisoned sub-word of the case
// (at least one per poisoned sub-word). Both counts are totalled and required non-zero.
class ri_test_wpois extends ri_test_err_base;
  localparam bit [72:0] INJ_2CHECK = 73'h3 << 65;  // two check bits, data intact
  string  part = "all";
  int     ncases = 6;
  // probe of the decoder's reads
  bit     probing;
  bit     psub[longint];  // poisoned sub-words of the current case (byte address / 8)
  int     n_prd;  // decoder responses carrying a poisoned sub-word of the case
  int     n_prd_sub[longint];
  // totals
  int     n_cases;
  int     n_mixed;  // tiles with clean and poisoned values (model decode)
  int     n_prd_all;

  // one stored tile of a case, as placed (data formats chapter, Weight image)
  typedef struct {
    int        b;
    int        col;
    bit [15:0] pat;
  } wtile_s;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // ---------------------------------------------------------------- probe
  // Scratchpad requests granted to the decoder's ports (metadata, value 0, value 1) and
  // their responses, in grant order per port (scratchpad chapter, fixed read latency).
  task probe();
    int unsigned prt[3] = '{SPM_P_WMETA, SPM_P_WVAL0, SPM_P_WVAL1};
    longint      q[3][$];
    while (probing) begin
      @(posedge env.axi_vif.clk);
      for (int i = 0; i < 3; i++) begin
        int unsigned p = prt[i];
        if (ri_tb_top.u_dut.spm_rsp_valid[p] === 1'b1 && q[i].size() != 0) begin
          longint w = q[i].pop_front();
          for (int s = 0; s < WBY / 8; s++)
            if (ri_tb_top.u_dut.spm_rsp_poison[p][s] === 1'b1 && psub.exists(w * WBY / 8 + s))
            begin
              n_prd++;
              if (n_prd_sub.exists(w * WBY / 8 + s)) n_prd_sub[w*WBY/8+s]++;
              else n_prd_sub[w*WBY/8+s] = 1;
            end
        end
        if (ri_tb_top.u_dut.spm_req_valid[p] === 1'b1 && ri_tb_top.u_dut.spm_req_ready[p] === 1'b1)
          q[i].push_back(longint'(ri_tb_top.u_dut.spm_req_addr[p]));
      end
    end
  endtask

  // ---------------------------------------------------------------- layer and weights
  // A resident matrix multiply of h x w pixels, c input channels (a multiple of 4), m
  // output channels; dt operand type, of output format; int4 weights with G = 32.
  function ri_layer mk(int h, int w, int c, int m, bit dt, bit of, bit int4);
    ri_layer l = new();
    l.mode = MODE_MATMUL;
    l.dtype = dt;
    l.out_fmt = of;
    l.act = ACT_NONE;
    l.wt_int4 = int4;
    l.wt_gsel = 0;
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
    return l;
  endfunction

  // A non-zero weight of the layer's type at (r, k).
  function void set_w(ri_wmat wm, ri_layer l, int r, int k);
    if (l.wt_int4) wm.set(r, k, ri_gen_wmat::nzval4());
    else if (l.dtype == DT_BF16) wm.set16(r, k, ri_gen_wmat::bf_normal());
    else wm.set(r, k, ri_gen_wmat::nzval());
  endfunction

  // The weight matrix of the tiles ts (rows beyond M left empty: they hold no value).
  function ri_wmat mk_w(ri_layer l, const ref wtile_s ts[$]);
    ri_wmat wm = new(l.out_c, l.kdim(), l.dtype == DT_BF16, l.wt_int4);
    foreach (ts[i])
      for (int e = 0; e < 16; e++)
        if (ts[i].pat[15-e] && 4 * ts[i].b + e / 4 < l.out_c) set_w(wm, l, 4 * ts[i].b + e / 4,
                                                                    4 * ts[i].col + e % 4);
    return wm;
  endfunction

  // ---------------------------------------------------------------- the specification
  // Value bytes of the image in stream order (data formats chapter): for each stored tile
  // (block row, column order), each value j of the tile in bitmap order with the byte
  // offsets (from the value array) it occupies and its channel. tix[] the tile of each.
  int v_lo[$];  // first byte of value i
  int v_hi[$];  // one past its last byte
  int v_ch[$];  // output channel
  int v_tile[$];
  int n_tiles;
  function void value_map(ri_layer l, ri_wmat wm);
    int off = 0;
    v_lo.delete();
    v_hi.delete();
    v_ch.delete();
    v_tile.delete();
    n_tiles = 0;
    for (int b = 0; b < l.br(); b++)
      for (int c = 0; c < l.kc(); c++) begin
        int n = 0;
        bit any = 0;
        for (int e = 0; e < 16; e++) if (wm.nz(4 * b + e / 4, 4 * c + e % 4)) any = 1;
        if (!any) continue;
        for (int e = 0; e < 16; e++) begin
          if (!wm.nz(4 * b + e / 4, 4 * c + e % 4)) continue;
          if (l.wt_int4) begin
            v_lo.push_back(off + n / 2);
            v_hi.push_back(off + n / 2 + 1);
          end else begin
            v_lo.push_back(off + n * l.ein());
            v_hi.push_back(off + (n + 1) * l.ein());
          end
          v_ch.push_back(4 * b + e / 4);
          v_tile.push_back(n_tiles);
          n++;
        end
        off += l.wt_int4 ? (n + 1) / 2 : n * l.ein();
        n_tiles++;
      end
  endfunction

  // Value i is poisoned: one of its bytes (value array at scratchpad address va) lies in a
  // poisoned sub-word.
  function bit v_pois(int i, longint va);
    for (longint a = va + v_lo[i]; a < va + v_hi[i]; a++) if (psub.exists(a >> 3)) return 1;
    return 0;
  endfunction

  // Poisoned channels, tiles with both clean and poisoned values, and channels with a
  // stored value that are clean. chpt: the channels a decoder keeping one poison bit per
  // tile would poison (every channel with a value in a tile that has a poisoned value),
  // the defect the case must tell apart.
  function void spec_pois(ri_layer l, longint va, output bit chp[], output bit chpt[],
                          output int nmix, output int nclean);
    bit tp[int];
    bit tc[int];
    bit has[];
    chp = new[l.out_c];
    chpt = new[l.out_c];
    has = new[l.out_c];
    foreach (chp[m]) begin
      chp[m] = 0;
      chpt[m] = 0;
      has[m] = 0;
    end
    foreach (v_lo[i]) begin
      has[v_ch[i]] = 1;
      if (v_pois(i, va)) begin
        chp[v_ch[i]] = 1;
        tp[v_tile[i]] = 1;
      end else tc[v_tile[i]] = 1;
    end
    foreach (v_lo[i]) if (tp.exists(v_tile[i])) chpt[v_ch[i]] = 1;
    nmix = 0;
    foreach (tp[t]) if (tc.exists(t)) nmix++;
    nclean = 0;
    foreach (chp[m]) if (has[m] && !chp[m]) nclean++;
  endfunction

  // Output lanes holding an element of a channel marked in chp.
  function void out_lanes(ri_layer l, const ref bit chp[], output bit lp[longint]);
    lp.delete();
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c; m++) begin
        longint a = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch + m * l.eout();
        if (chp[m]) for (int i = 0; i < l.eout(); i++) lp[(a+i)>>3] = 1;
      end
  endfunction

  // The outputs tell poison per value from poison per tile: the poisoned lanes or the
  // record's count differ.
  function bit tells(ri_layer l, const ref bit chp[], const ref bit chpt[]);
    bit a[longint];
    bit b[longint];
    out_lanes(l, chp, a);
    out_lanes(l, chpt, b);
    if (a.num() != b.num()) return 1;
    return spec_count(l, chp) != spec_count(l, chpt);
  endfunction

  // An output layout (pixel pitch up to 8 bytes above the packed one, base offset in the
  // word) under which the outputs tell the two apart, searched; the base is relative to
  // a word-aligned region. Returns 0 when none of the draws does.
  function bit pick_layout(ri_layer l, const ref bit chp[], const ref bit chpt[]);
    for (int i = 0; i < 64; i++) begin
      l.out_pix_pitch = (l.out_c + $urandom_range(8 / l.eout())) * l.eout();
      l.out_row_pitch = l.out_pix_pitch * l.out_w + 8 * $urandom_range(1);
      l.out_base = l.eout() * $urandom_range(WBY / l.eout() - 1);
      if (tells(l, chp, chpt)) return 1;
    end
    return 0;
  endfunction

  // Record poison_count (data formats chapter, Completion record; post-processor chapter,
  // write port): per pixel, its channels (one output-channel pass) are written word by
  // word, and each write counts the 64-bit lanes it writes that hold a poisoned element.
  function int spec_count(ri_layer l, const ref bit chp[]);
    int n = 0;
    for (int p = 0; p < l.pixels(); p++) begin
      longint oa = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                   longint'(p % l.out_w) * l.out_pix_pitch;
      bit lanes[longint];
      longint wd = -1;
      for (int m = 0; m < l.out_c; m++)
        for (int i = 0; i < l.eout(); i++) begin
          longint a = oa + m * l.eout() + i;
          if (a / WBY != wd) begin
            n += lanes.num();
            lanes.delete();
            wd = a / WBY;
          end
          if (chp[m]) lanes[a>>3] = 1;
        end
      n += lanes.num();
    end
    return n;
  endfunction

  // Sub-words that may be poisoned: wholly after the column-index array (a poisoned
  // pointer, header or column index is a format error instead) and holding a value byte.
  function void candidates(ri_layer l, output longint cs[$]);
    longint ce = l.wt_base + ri_bbcsr::col_off(l.br(), l.wt_tiles) + 2 * l.wt_tiles;
    longint va = l.wt_base + ri_bbcsr::val_off(l.br(), l.wt_tiles);
    cs.delete();
    for (longint s = (ce + 7) >> 3; 8 * s < va + l.wt_val_bytes; s++) cs.push_back(s);
  endfunction

  // ---------------------------------------------------------------- one case
  // Loads the operands of l (weights wm, the image at wt_off bytes into a word-aligned
  // region), makes the sub-words chosen by pick() uncorrectable, runs the command and
  // checks it. sel: sub-word indices relative to the first candidate (-1 entries: none);
  // nrand > 0 draws that many candidates at random instead, until a tile is mixed. The
  // output layout is l's when fix_out is set, else drawn (pick_layout); either way the case
  // must tell poison per value from poison per tile in the outputs.
  // ran: the case was built and run (with may_fail, a case that cannot be built is not
  // an error: the caller draws another).
  task run_case(string what, ri_layer l, ri_wmat wm, int wt_off, int sel[$], output bit ran,
                input int nrand = 0, input bit fix_out = 0, input bit may_fail = 0);
    byte unsigned img[];
    byte unsigned rgn[];
    byte unsigned act[];
    byte unsigned par[];
    byte unsigned outi[];
    byte unsigned guard[];
    int           tiles;
    int           vbytes;
    int           ra;
    int           act_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    longint       cs[$];
    longint       va;
    bit           chp[];
    bit           chpt[];
    bit           ok;
    int           ob_off;
    int           nmix;
    int           nclean;
    int           npc;
    int           idx;
    int           ntry = 0;
    ran = 0;
    spm_next = 0;
    env.errs.clear();
    ri_bbcsr::encode(wm, 0, img, tiles, vbytes);
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    l.in_base = spm_alloc(act_n);
    ra = spm_alloc(wt_off + img.size() + 8);
    l.wt_base = ra + wt_off;
    if (l.wt_int4) ri_gen_params::gen_fp(l.out_c, 1, l.out_fmt, feat_mag(l), par);
    else if (l.dtype == DT_BF16 || l.out_fmt) ri_gen_params::gen_fp(l.out_c, l.dtype, l.out_fmt,
                                                                   feat_mag(l), par);
    else ri_gen_params::gen(l.out_c, l.kdim(), par);
    l.param_base = spm_alloc(par.size());
    l.tag = tag_next++;
    value_map(l, wm);
    if (n_tiles != tiles) ri_log::error($sformatf("%s: %0d tiles placed, %0d encoded", what,
                                                  n_tiles, tiles));
    va = l.wt_base + ri_bbcsr::val_off(l.br(), tiles);
    candidates(l, cs);
    // the poisoned sub-words and the output layout (base relative to its region)
    l.out_base = 0;
    do begin
      psub.delete();
      if (nrand > 0) begin
        int k = (nrand < cs.size()) ? nrand : cs.size();
        while (psub.num() < k) psub[cs[$urandom_range(cs.size() - 1)]] = 1;
      end else foreach (sel[i]) if (sel[i] >= 0 && sel[i] < cs.size()) psub[cs[sel[i]]] = 1;
      spec_pois(l, va, chp, chpt, nmix, nclean);
      ok = psub.num() != 0 && nmix != 0 && nclean != 0;
      if (ok) ok = fix_out ? tells(l, chp, chpt) : pick_layout(l, chp, chpt);
      ntry++;
    end while (nrand > 0 && !ok && ntry < 50);
    if (!ok) begin
      string msg = $sformatf({"%s: stimulus: %0d poisoned sub-words, %0d tiles with clean ",
                              "and poisoned values, %0d clean channels with values, and no ",
                              "output layout drawn tells poison per value from per tile"},
                             what, psub.num(), nmix, nclean);
      if (may_fail) ri_log::info({msg, ": drawn again"});
      else ri_log::error(msg);
      return;
    end
    out_n = l.out_h * l.out_row_pitch;
    ob_off = l.out_base;
    l.out_base = spm_alloc(ob_off + out_n) + ob_off;
    if (l.wt_int4) queue_scales(l);
    npc = spec_count(l, chp);
    begin
      string s = "";
      string c = "";
      foreach (psub[x]) s = {s, $sformatf(" %05h", 8 * x)};
      foreach (chp[m]) if (chp[m]) c = {c, $sformatf(" %0d", m)};
      ri_log::info($sformatf({"%s: %s, image at %05h (values at %05h, %0d tiles, %0d bytes), ",
                              "poisoned sub-words%s; channels poisoned:%s; %0d mixed tiles; ",
                              "poison_count %0d expected (%0d with poison per tile)"}, what,
                             l.sprint(), l.wt_base, va, tiles, vbytes, s, c, nmix, npc,
                             spec_count(l, chpt)));
    end
    // operands
    act = new[act_n];
    foreach (act[i]) act[i] = 8'($urandom);
    if (l.dtype == DT_BF16) fill_bf16(act, 0);
    rgn = new[wt_off + img.size() + 8];
    foreach (rgn[i]) rgn[i] = 8'($urandom);
    foreach (img[i]) rgn[wt_off+i] = img[i];
    outi = new[ob_off + out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    load_blob(l.in_base, act);
    load_blob(ra, rgn);
    load_blob(l.param_base, par);
    load_blob(l.out_base - ob_off, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    submit();
    wait_done();
    // each poisoned sub-word: loaded again with its own bytes, two check bits flipped
    foreach (psub[x]) begin
      byte unsigned sb[];
      longint ea = ext_alloc(64);
      ri_dma_op op = new();
      sb = new[8];
      foreach (sb[i]) sb[i] = rgn[8*x+i-ra];
      env.put_ext(ea, sb);
      arm(INJ_TGT_SPM, INJ_2CHECK);
      env.model.inject_spm(INJ_2CHECK);
      op.dir = 0;
      op.ext_addr = ea;
      op.spm_addr = int'(8 * x);
      op.row_bytes = 8;
      add_dma(op);
      submit();
      wait_done();
      check_applied({what, ": scratchpad injection"});
    end
    clear_first();
    idx = next_idx();
    add(l.to_bits());
    store_blob(l.out_base - ob_off, ob_off + out_n);
    n_prd = 0;
    n_prd_sub.delete();
    submit();
    wait_done();
    check_case(what, idx, CPL_POISONED, ERR_SPM_UE);
    // one report: the capture as the model has it; several: their order is not fixed,
    // but every one is SPM_UE from SPM
    begin
      int          cv;
      int          cm;
      ri_err_rep_s ce;
      env.model.elog.capture(cv, ce, cm);
      if (cv == 1) check_log_case(what, ERR_SPM_UE, SRC_SPM);
      else begin
        check_first(what, ERR_SPM_UE, SRC_SPM);
        check_log(what);
      end
    end
    check_outputs(what, l, chp, npc, idx);
    check_happened(what, l, tiles, vbytes);
    n_cases++;
    ran = 1;
  endtask

  // The model's output poison and count against the specification's, and the written
  // record's count. Poison is stored per 64-bit lane (scratchpad chapter): an output lane
  // is poisoned when it holds a poisoned element (the output region is loaded clean).
  function void check_outputs(string what, ri_layer l, const ref bit chp[], input int npc,
                              input int idx);
    int       nbad = 0;
    int       k = rec_k(idx);
    bit       lp[longint];
    cpl_rec_t r;
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c; m++) begin
        longint a = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch + m * l.eout();
        if (chp[m]) for (int i = 0; i < l.eout(); i++) lp[(a+i)>>3] = 1;
      end
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c; m++) begin
        longint a = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch + m * l.eout();
        if (env.model.spm_pois[a] != lp.exists(a >> 3)) begin
          if (nbad < 8)
            ri_log::error($sformatf({"%s: the model's poison of pixel %0d channel %0d (lane ",
                                     "%05h): %0d, the specification's %0d"}, what, p, m,
                                    a & ~longint'(7), env.model.spm_pois[a], lp.exists(a >> 3)));
          nbad++;
        end
      end
    if (env.model.exp_cpl[k].rec.poison_count != npc)
      ri_log::error($sformatf("%s: the model's poison_count %0d, the specification's %0d", what,
                              env.model.exp_cpl[k].rec.poison_count, npc));
    if (!written_rec(env.model.exp_cpl[k].cmd, r))
      ri_log::error($sformatf("%s: record %0d not written", what, idx));
    else if (r.poison_count != npc)
      ri_log::error($sformatf({"%s: record poison_count %0d, expected %0d (the lanes of the ",
                               "poisoned channels only)"}, what, r.poison_count, npc));
    else ri_log::info($sformatf("%s: record poison_count %0d as expected", what, npc));
  endfunction

  // The case happened: the model's decode of the image as the command left it holds a
  // tile with clean and poisoned values, and the decoder read each poisoned sub-word.
  function void check_happened(string what, ri_layer l, int tiles, int vbytes);
    ri_tile_s    tl[$];
    ri_fmt_err_s fe;
    int          nm = 0;
    ri_bbcsr::decode(env.model.spm, env.model.spm_pois, l.wt_base, l.br(), l.kc(), tiles,
                     vbytes, tl, fe, l.dtype, l.wt_int4);
    if (fe.fail) ri_log::error($sformatf("%s: the model's decode fails check %0d", what,
                                         fe.check));
    foreach (tl[i]) begin
      int np = 0;
      for (int j = 0; j < tl[i].count; j++) np += tl[i].vpois[j];
      if (np != 0 && np != tl[i].count) nm++;
    end
    n_mixed += nm;
    n_prd_all += n_prd;
    ri_log::info($sformatf({"%s: model decode: %0d of %0d tiles with clean and poisoned ",
                            "values; decoder responses with a poisoned sub-word of the case: ",
                            "%0d"}, what, nm, tl.size(), n_prd));
    if (nm == 0) ri_log::error($sformatf("%s: no tile with clean and poisoned values", what));
    foreach (psub[x])
      if (!n_prd_sub.exists(x))
        ri_log::error($sformatf("%s: the decoder never read sub-word %05h poisoned", what, 8 * x));
  endfunction

  // ---------------------------------------------------------------- parts
  task part_rows();
    ri_layer l = mk(4, 2, 4, 7, DT_INT8, 0, 0);
    wtile_s  ts[$];
    int      sel[$];
    bit      ran;
    ts.push_back('{b: 1, col: 0, pat: 16'hFF00});
    // val_off(2, 1) = 32: the image at 4 mod 8 puts row 0 (bytes 0..3) in the sub-word
    // that also holds the column index, row 1 (bytes 4..7) in the next, the first
    // candidate
    sel.push_back(0);
    run_case("rows", l, mk_w(l, ts), 4, sel, ran, 0, 1);
  endtask

  task part_bf16();
    ri_layer l = mk(2, 3, 8, 8, DT_BF16, 1, 0);
    wtile_s  ts[$];
    int      sel[$];
    bit      ran;
    ts.push_back('{b: 0, col: 0, pat: 16'hFFFF});
    ts.push_back('{b: 1, col: 1, pat: 16'hF0F0});
    // val_off(2, 2) = 36: the dense tile's 32 bytes start in the middle of the sub-word
    // of the column indices; candidates 0, 1 and 2 hold its values 2..5, 6..9 and 10..13
    // (parts of two rows each)
    sel.push_back($urandom_range(2));
    run_case("bf16", l, mk_w(l, ts), 0, sel, ran);
  endtask

  task part_int4();
    for (int dt = 0; dt < 2; dt++) begin
      ri_layer l = mk(2, 2, 32, 8, dt, dt, 1);
      wtile_s  ts[$];
      int      sel[$];
      bit      ran;
      ts.push_back('{b: 0, col: 0, pat: 16'hFFFF});
      ts.push_back('{b: 1, col: 1, pat: 16'h7310});
      ts.push_back('{b: 1, col: 3, pat: 16'hA5A5});
      // val_off(2, 3) = 44: the dense tile's bytes 0..3 (nibbles 0..7, rows 0 and 1) end
      // the sub-word of the column indices; the first candidate holds its bytes 4..7 (rows
      // 2 and 3), the three bytes of the next tile and the first byte of the last (its
      // row 0), whose other bytes are clean
      sel.push_back(0);
      run_case(dt ? "int4 W4A16" : "int4 W4A8", l, mk_w(l, ts), 0, sel, ran);
    end
  endtask

  task part_straddle();
    for (int dt = 0; dt < 2; dt++) begin
      ri_layer l = mk(3, 2, 8, 8, dt, dt, 0);
      wtile_s  ts[$];
      int      sel[$];
      bit      ran;
      ts.push_back('{b: 0, col: 0, pat: 16'hE000});  // three values in row 0
      ts.push_back('{b: 0, col: 1, pat: 16'hFFFF});
      ts.push_back('{b: 1, col: 0, pat: 16'h0F0F});
      // val_off(2, 3) = 44, image at 4 mod 8: the values start a sub-word. INT8: the
      // dense tile's values 0..4 share it with the first tile's three (its row 1 split
      // after value 4), candidate 0 poisoned. BF16: the first tile's six bytes and the
      // dense tile's value 0 (its row 0 split after it), candidate 1 (values 1..4)
      // poisoned.
      sel.push_back(dt);
      run_case(dt ? "straddle BF16" : "straddle INT8", l, mk_w(l, ts), 4, sel, ran);
    end
  endtask

  // Eight tiles over four block rows; three of the value sub-words drawn until the case
  // tells poison per value from per tile.
  task part_multi();
    ri_layer l = mk(2, 2, 16, 16, DT_INT8, 0, 0);
    wtile_s  ts[$];
    int      sel[$];
    bit      ran;
    ts.push_back('{b: 0, col: 0, pat: 16'h8421});
    ts.push_back('{b: 0, col: 2, pat: 16'hFFFF});
    ts.push_back('{b: 1, col: 1, pat: 16'h0FF0});
    ts.push_back('{b: 1, col: 3, pat: 16'hC003});
    ts.push_back('{b: 2, col: 0, pat: 16'hF00F});
    ts.push_back('{b: 2, col: 2, pat: 16'h1111});
    ts.push_back('{b: 3, col: 1, pat: 16'hFFFF});
    ts.push_back('{b: 3, col: 3, pat: 16'h00FF});
    run_case("multi", l, mk_w(l, ts), 4 * $urandom_range(1), sel, ran, 3);
    if (ran && psub.num() != 3)
      ri_log::error($sformatf("multi: %0d poisoned sub-words, expected 3", psub.num()));
  endtask

  task part_rand();
    int nrun = 0;
    for (int n = 0; n < 5 * ncases && nrun < ncases; n++) begin
      int      kind = $urandom_range(3);  // INT8, BF16, W4A8, W4A16
      bit      int4 = kind >= 2;
      bit      dt = (kind == 1 || kind == 3);
      int      m = $urandom_range(16, 5);
      int      c = int4 ? 32 * $urandom_range(2, 1) : 4 * $urandom_range(8, 1);
      ri_layer l = mk($urandom_range(3, 1), $urandom_range(4, 1), c, m, dt,
                      1'($urandom_range(1)), int4);
      wtile_s  ts[$];
      int      sel[$];
      bit      ran;
      for (int b = 0; b < l.br(); b++)
        for (int k = 0; k < l.kc(); k++)
          if ($urandom_range(99) < 45) begin
            bit [15:0] p;
            do p = ($urandom_range(3) == 0) ? 16'hFFFF : 16'($urandom); while (p == 0);
            // rows beyond M hold no value
            for (int e = 0; e < 16; e++) if (4 * b + e / 4 >= m) p[15-e] = 0;
            if (p != 0) ts.push_back('{b: b, col: k, pat: p});
          end
      if (ts.size() == 0) ts.push_back('{b: 0, col: 0, pat: 16'hFFFF});
      run_case($sformatf("rand %0d", n), l, mk_w(l, ts), 4 * $urandom_range(WBY / 4 - 1), sel,
               ran, $urandom_range(3, 1), 0, 1);
      if (ran) nrun++;
    end
    if (nrun != ncases) ri_log::error($sformatf("rand: %0d of %0d cases run", nrun, ncases));
  endtask

  virtual task body();
    void'($value$plusargs("PART=%s", part));
    void'($value$plusargs("N=%d", ncases));
    probing = 1;
    fork
      probe();
    join_none
    if (part == "rows" || part == "all") part_rows();
    if (part == "bf16" || part == "all") part_bf16();
    if (part == "int4" || part == "all") part_int4();
    if (part == "straddle" || part == "all") part_straddle();
    if (part == "multi" || part == "all") part_multi();
    if (part == "rand" || part == "all") part_rand();
    probing = 0;
    ri_log::info($sformatf({"weight poison per value: %0d cases, %0d tiles with clean and ",
                            "poisoned values, %0d decoder responses with a poisoned sub-word"},
                           n_cases, n_mixed, n_prd_all));
    if (n_cases == 0 || n_mixed == 0 || n_prd_all == 0)
      ri_log::error($sformatf("PART=%s: %0d cases run, %0d mixed tiles, %0d poisoned reads", part,
                              n_cases, n_mixed, n_prd_all));
  endtask
endclass
