// ri_test_int4_fmt: weight-format checks on an INT4 image at the top level (formats chapter,
// INT4 weights and Format checks; weight stream decoder chapter, Format checks). A 1x1
// convolution with INT4 weights (random 50 % zeros, so counts of both parities) is queued,
// one header of its image is corrupted in external memory before the load, and the
// compute command must abort with class FORMAT, err_info {block row, tile position,
// check} and err_addr the scratchpad address of the header the chapter names:
//   +CHECK=popcount  an odd count c of a tile of block row 0 raised to c + 1, pattern
//                    unchanged: POPCOUNT at that tile's header (ceil((c+1)/2) = ceil(c/2),
//                    so the row's value bytes still add up: POPCOUNT is the only check
//                    that fails).
//   +CHECK=valbytes  an even count c < 16 of a tile of block row 1 (0 with one block row)
//                    raised to c + 1 with one more pattern bit: popcount matches, but the
//                    row's INT4 byte sum (ceil(count/2) per tile) grows by one byte, so
//                    VAL_BYTES at the header of the row's last tile.
// The model's prediction (which the scoreboard compares) must be the chapter's; the
// first-error capture and the error log are checked. A clean INT4 layer after it (other
// scratchpad region, other group size) must run exactly as the model predicts (the abort
// flushed the partials and sums with the banks). +WT=a8|a16 selects the activations.
// The column-range modes run a matrix multiply with 50 % random zeros, two or three
// weight groups and two or more K-slices, whose image gets one column index at or above
// KC (KC itself, a little above it, or 0xFFFF); the record is COL_RANGE with the block
// row, the tile's position in it and the address of its column index:
//   +CHECK=colrange_gend     the tile after the last tile of a group-end K-slice's
//                    segment (position 1 or more in its block row): the decoder reads its
//                    column with that segment, as the column ending it. +PLACE=first: the
//                    group-end K-slice of group 0 (at Vision-inference the first K-slice);
//                    later: that of a later group; lastrow: the last block row.
//   +CHECK=colrange_gfirst   the tile that opens a group-end K-slice's segment of its block
//                    row. +PLACE=row: it is the block row's first tile (its column is the
//                    first column of the base-table load); seg: the block row has a tile
//                    in the K-slice before, which does not end a group (the failing column
//                    is read as the column ending that segment).
//   +CHECK=colrange_nogend   the tile after the last tile of a segment of a K-slice that
//                    does not end a group (nor, where the group has one, does the next).
// Each run asserts, from the image read back and from the model's decode of the loaded
// image, that the named case is there (position, K-slice of the tile before it, group end
// or not) and logs it. The segment shape in the K-slice is drawn: as generated, one tile,
// or thinned.
class ri_test_int4_fmt extends ri_test_err_base;
  string check = "popcount";
  string wts = "a8";
  string place = "first";
  // plan of a column-range run, applied to the generated weights by feat_hook
  bit    hk_on;
  int    hk_b;      // block row of the failing tile
  int    hk_c0;     // tile columns of row hk_b cleared: [hk_c0, hk_c1), but hk_keep
  int    hk_c1;
  int    hk_keep;   // tile column given a non-zero (the tile before the failing one, or it)
  int    hk_thin0;  // tile columns [hk_thin0, hk_keep) of row hk_b: each cleared at random
  int    hk_next;   // tile column given a non-zero: the failing tile (-1: none)

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("CHECK=%s", check));
    void'($value$plusargs("WT=%s", wts));
    void'($value$plusargs("PLACE=%s", place));
    max_cycles = 2000000;
  endfunction

  function ri_layer shape(int gs);
    bit dt = (wts == "a16");
    ri_layer l = ri_test_int4::mk(MODE_CONV, 1, ri_test_int4::cp_for(1, gs, 2, 0),
                                  (CFG.NUM_LANES < 16) ? 12 : 16, gs, dt);
    l.residual_en = 0;
    return l;
  endfunction

  virtual task body();
    ri_layer      l;
    ri_int4_img   img = new();
    int           gs = 32 << $urandom_range(3);
    int           idx;
    int           k;
    int           brow = -1;
    int           tpos = 0;
    int           chk;
    longint       hoff = 0;
    bit [31:0]    info;
    longint       addr;
    byte unsigned h[] = new[4];
    if (check.len() > 9 && check.substr(0, 8) == "colrange_") begin
      colrange();
      return;
    end
    spm_next = 0;
    l = shape(gs);
    l = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    idx = next_idx() - 1;
    img.read(env.mem, l, feat_wt_ext);
    case (check)
      "popcount": begin
        chk = FMT_POPCOUNT;
        for (int i = img.row_first[0]; i < img.row_first[0] + img.row_n[0] && brow < 0; i++)
          if (img.t[i].cnt % 2 == 1 && img.t[i].cnt < 16) begin
            ri_int4_img::tile_s x = img.t[i];
            h = '{x.pat[7:0], x.pat[15:8], 8'(x.cnt + 1), 8'((x.cnt + 1) >> 8)};
            ri_int4_img::patch(env, img.ea + x.hoff, h);
            brow = 0;
            tpos = x.pos;
            hoff = x.hoff;
            ri_log::info($sformatf("int4 fmt: tile %0d of block row 0 count %0d -> %0d", x.pos,
                                   x.cnt, x.cnt + 1));
          end
      end
      "valbytes": begin
        int b = (img.br > 1) ? 1 : 0;
        chk = FMT_VAL_BYTES;
        for (int i = img.row_first[b]; i < img.row_first[b] + img.row_n[b] && brow < 0; i++)
          if (img.t[i].cnt % 2 == 0 && img.t[i].cnt < 16) begin
            ri_int4_img::tile_s x = img.t[i];
            ri_int4_img::tile_s xl = img.t[img.row_first[b] + img.row_n[b] - 1];
            bit [15:0] p = x.pat;
            for (int e = 15; e >= 0; e--)
              if (!p[15-e]) begin
                p[15-e] = 1'b1;
                break;
              end
            h = '{p[7:0], p[15:8], 8'(x.cnt + 1), 8'((x.cnt + 1) >> 8)};
            ri_int4_img::patch(env, img.ea + x.hoff, h);
            brow = b;
            tpos = xl.pos;
            hoff = xl.hoff;
            ri_log::info($sformatf({"int4 fmt: tile %0d of block row %0d count %0d -> %0d ",
                                    "(pattern %04h -> %04h); the row's last tile is %0d"}, x.pos,
                                   b, x.cnt, x.cnt + 1, x.pat, p, xl.pos));
          end
      end
      default: ri_log::error({"int4 fmt: unknown +CHECK=", check});
    endcase
    if (brow < 0) begin
      ri_log::error({"int4 fmt: no tile to corrupt for ", check});
      return;
    end
    clear_first();
    submit();
    k = rec_k(idx);
    info = {16'(brow), 12'(tpos), 4'(chk)};
    addr = l.wt_base + hoff;
    if (env.model.exp_cpl[k].rec.err_class != ERR_FORMAT ||
        env.model.exp_cpl[k].rec.err_info != info || env.model.exp_cpl[k].rec.err_addr_lo != addr)
      ri_log::error($sformatf({"int4 fmt: the reference model predicts class %0d info %08h ",
                               "addr %05h, the decoder chapter %0d %08h %05h"},
                              env.model.exp_cpl[k].rec.err_class,
                              env.model.exp_cpl[k].rec.err_info,
                              env.model.exp_cpl[k].rec.err_addr_lo, ERR_FORMAT, info, addr));
    wait_done();
    check_case({"int4 format ", check}, idx, CPL_ABORTED, ERR_FORMAT);
    check_log_case({"int4 format ", check}, ERR_FORMAT, SRC_WSD);
    // a clean INT4 layer in a fresh region
    begin
      ri_layer l2 = shape(32 << ((gsel_next(gs)) % 4));
      spm_next = (spm_next + 4095) / 4096 * 4096;
      l2 = queue_feat(l2, ri_gen_wmat::SP_RAND50);
      submit();
      wait_done();
      check_case("int4 clean layer after the format error", next_idx() - 2, CPL_OK, ERR_NONE);
    end
  endtask

  // ---------------------------------------------------------------- column range
  // K-slices of INT4 layer l (dataflow chapter, Loop nest, INT4 weights): K-slice s covers
  // tile columns s*KS .. s*KS+KS-1 and ends a weight group when (s+1)*KS*4 is a multiple
  // of G or s is the last K-slice.
  static function int slice_of(ri_layer l, int c);
    return c / ri_int4_img::ks_cols(l);
  endfunction

  static function int n_slices(ri_layer l);
    int ks = ri_int4_img::ks_cols(l);
    return (l.kc() + ks - 1) / ks;
  endfunction

  static function bit slice_gend(ri_layer l, int s);
    return ((s + 1) * ri_int4_img::ks_cols(l) * 4) % l.gsize() == 0 || s == n_slices(l) - 1;
  endfunction

  // Column-range plan on the generated weights of block row hk_b: tile columns [hk_c0,
  // hk_c1) cleared (hk_keep excepted), [hk_thin0, hk_keep) each cleared with probability
  // one half, then one non-zero in channel 4*hk_b at the first element of tile columns
  // hk_keep and hk_next (a real input channel: in_c >= Cp - 3), so those tiles are stored.
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    if (!hk_on) return;
    for (int c = 0; c < (w.k + 3) / 4; c++) begin
      bit clr = (c >= hk_c0 && c < hk_c1 && c != hk_keep) ||
          (c >= hk_thin0 && c < hk_keep && $urandom_range(1) == 0);
      if (clr)
        for (int m = 4 * hk_b; m < 4 * hk_b + 4 && m < w.m; m++)
          for (int k = 4 * c; k < 4 * c + 4 && k < w.k; k++) w.set(m, k, 0);
    end
    w.set(4 * hk_b, 4 * hk_keep, ri_test_int4::nz4());
    if (hk_next >= 0) w.set(4 * hk_b, 4 * hk_next, ri_test_int4::nz4());
  endfunction

  // Group sizes a column-range mode can use with ng groups: the Sensor-hub scratchpad
  // takes K up to 256 (G 128 only with two groups); colrange_gend +PLACE=first needs G/4
  // at most the window's K-slice at Vision-inference (so K-slice 0 ends group 0), and
  // the modes on a K-slice that does not end a group need G/4 above it.
  function void colrange_gs(int ksw, int ng, ref int gl[$]);
    bit sen = CFG.NUM_LANES < 16;
    gl.delete();
    for (int gs = 32; gs <= 256; gs *= 2) begin
      bit ok = 1;
      if (sen && (gs == 256 || (gs == 128 && ng > 2))) ok = 0;
      if (check == "colrange_gend" && place == "first" && (sen ? gs > 64 : gs / 4 > ksw)) ok = 0;
      if ((check == "colrange_nogend" || (check == "colrange_gfirst" && place == "seg")) &&
          gs / 4 <= ksw)
        ok = 0;
      if (ok) gl.push_back(gs);
    end
  endfunction

  // The column-range modes (header): plans the case, queues the layer with it, patches
  // the failing column, checks the model's prediction against the chapters, that the
  // named case is in the image and in the model's decode, the record and the capture,
  // then runs a clean INT4 layer.
  task colrange();
    ri_layer            l;
    ri_int4_img         img = new();
    ri_int4_img         im2 = new();
    ri_int4_img::tile_s x;
    ri_tile_s           tl[$];
    ri_fmt_err_s        fe;
    bit                 dt = (wts == "a16");
    int                 ksw = dt ? CFG.WIN_CH / 8 : CFG.WIN_CH / 4;
    bit                 sen = CFG.NUM_LANES < 16;
    bit                 look = 1;  // the failing column ends the segment of the tile before
    bit                 want_gend;  // the K-slice of the tile before it ends a group
    int                 gl[$];
    int                 cand[$];
    int                 gs;
    int                 ng;
    int                 br;
    int                 kc;
    int                 ks;
    int                 ns;
    int                 g;
    int                 s0;
    int                 s1;
    int                 q0;  // K-slice of the tile before the failing one: [q0, q0 + ks)
    int                 cx = -1;  // its tile column
    int                 cn;  // the failing tile's tile column before the patch
    int                 shp = 0;
    int                 b;
    int                 ti = -1;
    int                 p;
    int                 newc;
    int                 idx;
    int                 k;
    int                 nrow = 0;
    int                 lastc = -1;
    bit          [31:0] info;
    longint             addr;
    byte unsigned       h[] = new[2];
    string              what;
    string              shape_s[3] = '{"as generated", "one tile", "thinned"};
    string              gend_s[2] = '{"which does not end a weight group",
                                      "which ends a weight group"};

    if ((check == "colrange_gend" && place != "first" && place != "later" &&
         place != "lastrow") || (check == "colrange_gfirst" && place != "row" &&
                                 place != "seg") ||
        (check != "colrange_gend" && check != "colrange_gfirst" &&
         check != "colrange_nogend")) begin
      ri_log::error({"int4 fmt: unknown +CHECK=", check, " +PLACE=", place});
      return;
    end
    look = !(check == "colrange_gfirst" && place == "row");
    want_gend = (check == "colrange_gend");
    ng = (check == "colrange_gend" && place == "later") ? 3 :
        (check == "colrange_gend" && place == "lastrow") ? $urandom_range(3, 2) : 2;
    colrange_gs(ksw, ng, gl);
    if (gl.size() == 0) begin
      ri_log::error($sformatf("int4 fmt %s: no group size for %0d groups", check, ng));
      return;
    end
    gs = gl[$urandom_range(gl.size() - 1)];
    l = ri_test_int4::mk(MODE_MATMUL, 1, ri_test_int4::cp_for(1, gs, ng, 0),
                         $urandom_range(sen ? 16 : 40, 5), gs, dt);
    l.residual_en = 0;
    br = l.br();
    kc = l.kc();
    ks = ri_int4_img::ks_cols(l);
    ns = n_slices(l);
    if (ns < 2 || l.ngroups() != ng || br < 2) begin
      ri_log::error($sformatf("int4 fmt %s: layer with %0d K-slices, %0d groups, %0d block rows",
                              check, ns, l.ngroups(), br));
      return;
    end
    b = (place == "lastrow") ? br - 1 : $urandom_range(br - 2);
    case (check)
      "colrange_gend": begin
        g = (place == "first") ? 0 : (place == "later") ? $urandom_range(ng - 2, 1) :
            $urandom_range(ng - 2);
        ri_int4_img::gend_cols(l, g, s0, s1);
        q0 = s0;
        cn = ($urandom_range(3) != 0) ? s1 : $urandom_range(kc - 1, s1);
      end
      "colrange_nogend": begin
        // a K-slice that does not end a group, the next one not either where possible
        for (int s = 0; s < ns - 1; s++)
          if (!slice_gend(l, s) && !slice_gend(l, s + 1)) cand.push_back(s);
        if (cand.size() == 0)
          for (int s = 0; s < ns - 1; s++) if (!slice_gend(l, s)) cand.push_back(s);
        if (cand.size() == 0) begin
          ri_log::error($sformatf("int4 fmt %s: no K-slice without a group end (G=%0d KS=%0d)",
                                  check, gs, ks));
          return;
        end
        q0 = cand[$urandom_range(cand.size() - 1)] * ks;
        cn = q0 + ks;
      end
      default: begin  // colrange_gfirst
        g = $urandom_range(ng - 1);
        ri_int4_img::gend_cols(l, g, s0, s1);
        cn = $urandom_range(s1 - 1, s0);
        q0 = s0 - ks;
        if (look && (s0 < ks || slice_gend(l, s0 / ks - 1))) begin
          ri_log::error($sformatf({"int4 fmt %s: the group-end K-slice %0d of group %0d has ",
                                   "no K-slice of its group before it"}, check, s0 / ks, g));
          return;
        end
      end
    endcase
    if (look) begin
      cx = ($urandom_range(1) != 0) ? q0 + ks - 1 : $urandom_range(q0 + ks - 1, q0);
      shp = $urandom_range(2);
      hk_c0 = (shp == 1) ? q0 : cx + 1;
      hk_c1 = cn;
      hk_keep = cx;
      hk_thin0 = (shp == 2) ? q0 : cx;
      hk_next = cn;
    end else begin
      hk_c0 = 0;
      hk_c1 = cn;
      hk_keep = cn;
      hk_thin0 = cn;
      hk_next = -1;
    end
    hk_b = b;
    hk_on = 1;
    spm_next = 0;
    l = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    hk_on = 0;
    idx = next_idx() - 1;
    img.read(env.mem, l, feat_wt_ext);
    for (int i = img.row_first[b]; i < img.row_first[b] + img.row_n[b]; i++)
      if (img.t[i].col == cn) ti = i;
    if (ti < 0 || (look && (img.t[ti].pos == 0 || img.t[ti - 1].col != cx)) ||
        (!look && img.t[ti].pos != 0)) begin
      ri_log::error($sformatf({"int4 fmt %s: the image of block row %0d does not hold the ",
                               "planned tiles (column %0d after column %0d)"}, check, b, cn,
                              cx));
      return;
    end
    x = img.t[ti];
    p = x.pos;
    case ($urandom_range(2))
      0: newc = kc;
      1: newc = kc + $urandom_range(64, 1);
      default: newc = 16'hFFFF;
    endcase
    h = '{8'(newc), 8'(newc >> 8)};
    ri_int4_img::patch(env, img.ea + x.coff, h);
    addr = l.wt_base + x.coff;
    info = {16'(b), 12'(p), 4'(FMT_COL_RANGE)};
    what = $sformatf({"int4 %s%s G=%0d NG=%0d KS=%0d KC=%0d %0d K-slices W4A%0d: block ",
                      "row %0d of %0d, tile position %0d, column %0d -> %0d"}, check,
                     (check == "colrange_nogend") ? "" : {" ", place}, gs, ng, ks, kc, ns,
                     dt ? 16 : 8, b, br, p, cn, newc);
    // the named case, from the image as patched
    im2.read(env.mem, l, feat_wt_ext);
    if (im2.t[ti].b != b || im2.t[ti].pos != p || im2.t[ti].col != newc || newc < kc)
      ri_log::error({what, ": the patched image does not hold the failing column"});
    if (look) begin
      int sp = slice_of(l, im2.t[ti - 1].col);
      if (p < 1 || im2.t[ti - 1].b != b || slice_gend(l, sp) != want_gend ||
          newc < (sp + 1) * ks)
        ri_log::error($sformatf({"%s: in the image the tile before it is at column %0d, ",
                                 "K-slice %0d (group end %0d, the case needs %0d)"}, what,
                                im2.t[ti - 1].col, sp, slice_gend(l, sp), want_gend));
      if (check == "colrange_gfirst" && !slice_gend(l, slice_of(l, cn)))
        ri_log::error({what, ": the failing tile did not open a group-end K-slice"});
      ri_log::info($sformatf({"%s: the tile before it (position %0d) is at column %0d in ",
                              "K-slice %0d, %s, its segment %s; the failing column is read ",
                              "as the column ending that segment"}, what, p - 1,
                             im2.t[ti - 1].col, sp, gend_s[slice_gend(l, sp)], shape_s[shp]));
    end else begin
      if (p != 0 || !slice_gend(l, slice_of(l, cn)))
        ri_log::error({what, ": the failing tile is not the first of its block row in a ",
                       "group-end K-slice"});
      ri_log::info($sformatf({"%s: the first tile of the block row, which opened the ",
                              "segment of group-end K-slice %0d; its column is the block ",
                              "row's first column of the base-table load"}, what,
                             slice_of(l, cn)));
    end
    clear_first();
    submit();
    k = rec_k(idx);
    if (env.model.exp_cpl[k].rec.err_class != ERR_FORMAT ||
        env.model.exp_cpl[k].rec.err_info != info || env.model.exp_cpl[k].rec.err_addr_lo != addr)
      ri_log::error($sformatf({"%s: the reference model predicts class %0d info %08h addr %05h, ",
                               "the formats chapter %0d %08h %05h"}, what,
                              env.model.exp_cpl[k].rec.err_class,
                              env.model.exp_cpl[k].rec.err_info,
                              env.model.exp_cpl[k].rec.err_addr_lo, ERR_FORMAT, info, addr));
    // the named case, from the model's decode of the image it loaded
    ri_bbcsr::decode(env.model.spm, env.model.spm_pois, l.wt_base, br, kc, l.wt_tiles,
                     l.wt_val_bytes, tl, fe, l.dtype, 1);
    foreach (tl[i])
      if (tl[i].brow == b) begin
        nrow++;
        lastc = tl[i].col;
      end
    if (!fe.fail || fe.check != FMT_COL_RANGE || fe.brow != b || fe.tpos != p || fe.addr != addr ||
        nrow != p || (look && slice_gend(l, slice_of(l, lastc)) != want_gend))
      ri_log::error($sformatf({"%s: the model's decode fails %0d check %0d block row %0d ",
                               "position %0d address %05h after %0d tiles of the block row, ",
                               "the last at column %0d"}, what, fe.fail, fe.check, fe.brow,
                              fe.tpos, fe.addr, nrow, lastc));
    else if (nrow == 0)
      ri_log::info($sformatf({"%s: the model decodes no tile of the block row before it, ",
                              "then COL_RANGE at %05h"}, what, fe.addr));
    else
      ri_log::info($sformatf({"%s: the model decodes %0d tiles of the block row before it, ",
                              "the last at column %0d (K-slice %0d, group end %0d), then ",
                              "COL_RANGE at %05h"}, what, nrow, lastc, slice_of(l, lastc),
                             slice_gend(l, slice_of(l, lastc)), fe.addr));
    wait_done();
    check_case(what, idx, CPL_ABORTED, ERR_FORMAT);
    check_log_case(what, ERR_FORMAT, SRC_WSD);
    // a clean INT4 layer in a fresh region
    begin
      ri_layer l2 = shape(32 << ((gsel_next(gs)) % 4));
      spm_next = (spm_next + 4095) / 4096 * 4096;
      l2 = queue_feat(l2, ri_gen_wmat::SP_RAND50);
      submit();
      wait_done();
      check_case("int4 clean layer after the format error", next_idx() - 2, CPL_OK, ERR_NONE);
    end
  endtask

  static function int gsel_next(int gs);
    return ri_test_int4::gsel_of(gs) + 1;
  endfunction
endclass
