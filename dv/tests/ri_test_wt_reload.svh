// ri_test_wt_reload: a weight image rewritten in place between two compute commands (weight
// stream decoder chapter, Limitations; interfaces chapter, wsd_job_t.cmd_first; formats
// chapter, weight image: every command reads its own image). Per round: command 1 computes
// a resident INT8 layer with image A; a DMA load then writes image B over A (same wt_base,
// same tile count and value byte count, a different distribution of the tiles over the
// block rows, other tile columns, patterns and values); command 2 (wait_prev = 1) computes
// the same layer shape, input and parameters with image B into its own output region.
// Both outputs are stored and, with both records, checked against the model by the
// scoreboard. The test asserts that the two images have equal sizes and image fields and
// different block-row pointers, that the layer is one pass of the decoder's base table (so
// the pass's first block row is the same in both commands), and that command 2's
// descriptor has wait_prev set. +ROUNDS sets the round count (1x1 and 3x3 layers).
class ri_test_wt_reload extends ri_test_base;
  int rounds = 3;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  // A resident INT8 convolution (1x1, or 3x3 with one pixel of padding), packed HWC pitches.
  function ri_layer conv(int h, int w, int c, int m, int k);
    ri_layer l = new();
    l.mode          = MODE_CONV;
    l.dtype         = DT_INT8;
    l.out_fmt       = 0;
    l.kh            = k;
    l.kw            = k;
    l.pad_top       = (k == 3) ? 1 : 0;
    l.pad_left      = l.pad_top;
    l.in_h          = h;
    l.in_w          = w;
    l.in_c          = c;
    l.out_h         = h;
    l.out_w         = w;
    l.out_c         = m;
    l.in_pix_pitch  = l.cp() * l.ein();
    l.in_row_pitch  = l.in_pix_pitch * w;
    l.out_pix_pitch = m * l.eout();
    l.out_row_pitch = l.out_pix_pitch * w;
    return l;
  endfunction

  // A matrix of l's shape whose block row b holds ntile[b] tiles in random distinct tile
  // columns; the t-th stored tile (block-row order) has pcnt[t] present elements in random
  // positions, each a random non-zero value.
  function ri_wmat build(ri_layer l, int ntile[], int pcnt[]);
    ri_wmat w = new(l.out_c, l.kdim(), 0);
    int     kc = l.kc();
    int     t = 0;
    foreach (ntile[b]) begin
      int cols[$];
      for (int c = 0; c < kc; c++) cols.push_back(c);
      cols.shuffle();
      while (cols.size() > ntile[b]) void'(cols.pop_back());
      cols.sort();
      foreach (cols[j]) begin
        int el[$];
        for (int e = 0; e < 16; e++) el.push_back(e);
        el.shuffle();
        for (int i = 0; i < pcnt[t]; i++)
        w.set(4 * b + el[i] / 4, 4 * cols[j] + el[i] % 4, ri_gen_wmat::nzval());
        t++;
      end
    end
    return w;
  endfunction

  // Tile counts of image B: tiles moved between block rows of A's counts (same total, each
  // row within 0..kc), at least one row changed; one move may empty a block row.
  function void move_tiles(const ref int na[], input int kc, output int nb[]);
    int br = na.size();
    nb = na;
    for (int mv = 0; mv < 3; mv++) begin
      int src = $urandom_range(br - 1);
      int dst = $urandom_range(br - 1);
      int room = kc - nb[dst];
      int d = (nb[src] < room) ? nb[src] : room;
      if (src == dst || d == 0) continue;
      if (mv != 0 || $urandom_range(1)) d = $urandom_range(d, 1);
      nb[src] -= d;
      nb[dst] += d;
    end
    if (same(na, nb)) begin
      // a fixed move: one tile from the first row with tiles to the first row with room
      int src = -1;
      int dst = -1;
      foreach (nb[b]) if (src < 0 && nb[b] > 0) src = b;
      foreach (nb[b]) if (dst < 0 && b != src && nb[b] < kc) dst = b;
      if (src >= 0 && dst >= 0) begin
        nb[src]--;
        nb[dst]++;
      end
    end
  endfunction

  function bit same(const ref int x[], const ref int y[]);
    foreach (x[i]) if (x[i] != y[i]) return 0;
    return 1;
  endfunction

  // Block rows whose first-tile or first-value pointer differs between two images.
  function int ptr_diffs(const ref byte unsigned x[], const ref byte unsigned y[], input int br);
    int n = 0;
    for (int b = 0; b < br; b++) begin
      int tx = ri_bbcsr::rd32(x, 8 * b);
      int ty = ri_bbcsr::rd32(y, 8 * b);
      int vx = ri_bbcsr::rd32(x, 8 * b + 4);
      int vy = ri_bbcsr::rd32(y, 8 * b + 4);
      if (tx != ty || vx != vy) n++;
    end
    return n;
  endfunction

  task round(int r);
    int                           k = (r % 2 == 0) ? 3 : 1;
    int                           c = (WBY == 32) ? 32 : 8;
    int                           m = 4 * $urandom_range((WBY == 32) ? 12 : 6, 3);
    int                           hw = (WBY == 32) ? $urandom_range(8, 4) : $urandom_range(5, 3);
    ri_layer                      a = conv(hw, hw, c, m, k);
    ri_layer                      b;
    int                           br = a.br();
    int                           kc = a.kc();
    int                           na                                                             [];
    int                           nb                                                             [];
    int                           pa                                                             [];
    int                           pb                                                             [];
    int                           ntiles = 0;
    int                           tiles_a;
    int                           tiles_b;
    int                           vb_a;
    int                           vb_b;
    int                           out_n = a.out_h * a.out_row_pitch;
    int                           ndiff = 0;
    ri_wmat                       wa;
    ri_wmat                       wb;
    byte unsigned                 img_a                                                          [];
    byte unsigned                 img_b                                                          [];
    byte unsigned                 act                                                            [];
    byte unsigned                 par                                                            [];
    byte unsigned                 outi                                                           [];
    byte unsigned                 guard                                                          [];
    bit           [DESC_BITS-1:0] db;
    ri_layer                      chk = new();
    spm_next = 0;
    // tile counts of A: every row at least one tile and at most kc - 1 (room to move)
    na       = new[br];
    foreach (na[i]) begin
      na[i] = $urandom_range(kc - 1, 1);
      ntiles += na[i];
    end
    move_tiles(na, kc, nb);
    // the same multiset of per-tile element counts in both images, in another order
    pa = new[ntiles];
    foreach (pa[i]) pa[i] = $urandom_range(16, 1);
    pb = pa;
    pb.shuffle();
    wa = build(a, na, pa);
    wb = build(a, nb, pb);
    ri_bbcsr::encode(wa, 0, img_a, tiles_a, vb_a, 0);
    ri_bbcsr::encode(wb, 0, img_b, tiles_b, vb_b, 0);
    // the hazard's preconditions: equal image fields and sizes, different pointers
    if (tiles_a != tiles_b || vb_a != vb_b || img_a.size() != img_b.size())
      ri_log::error($sformatf(
                    "wt_reload: images differ in fields: tiles %0d/%0d bytes %0d/%0d",
                    tiles_a,
                    tiles_b,
                    vb_a,
                    vb_b
                    ));
    ndiff = ptr_diffs(img_a, img_b, br);
    if (ndiff == 0 || same(na, nb))
      ri_log::error("wt_reload: images A and B have the same block-row pointers");
    if (br > acc_entries(CFG))
      ri_log::error(
          $sformatf(
          "wt_reload: %0d block rows, more than one pass (%0d entries)", br, acc_entries(CFG)));
    ri_log::info($sformatf(
                 "wt_reload round %0d: %0d block rows, %0d tile columns, %0d tiles, %s",
                 r,
                 br,
                 kc,
                 tiles_a,
                 $sformatf(
                     "%0d value bytes, %0d pointers differ", vb_a, ndiff
                 )
                 ));
    foreach (na[i])
      ri_log::info($sformatf("  block row %0d: %0d tiles in A, %0d in B", i, na[i], nb[i]));
    // operands of both commands: input, parameters, image A, two output regions
    act = new[a.in_h * a.in_row_pitch];
    foreach (act[i]) act[i] = 8'($urandom);
    ri_gen_params::gen(a.out_c, a.kdim(), par);
    a.in_base      = spm_alloc(act.size());
    a.wt_base      = spm_alloc(img_a.size());
    a.param_base   = spm_alloc(par.size());
    a.out_base     = spm_alloc(out_n);
    a.wt_tiles     = tiles_a;
    a.wt_val_bytes = vb_a;
    a.tag          = tag_next++;
    a.wait_prev    = 1;
    b              = conv(hw, hw, c, m, k);
    b.in_base      = a.in_base;
    b.wt_base      = a.wt_base;
    b.param_base   = a.param_base;
    b.out_base     = spm_alloc(out_n);
    b.wt_tiles     = tiles_b;
    b.wt_val_bytes = vb_b;
    b.tag          = tag_next++;
    b.wait_prev    = 1;
    load_blob(a.in_base, act);
    load_blob(a.wt_base, img_a);
    load_blob(a.param_base, par);
    outi = new[out_n];
    foreach (outi[i]) outi[i] = 8'($urandom);
    load_blob(a.out_base, outi);
    foreach (outi[i]) outi[i] = 8'($urandom);
    load_blob(b.out_base, outi);
    guard = new[4 * WBY];
    load_blob(spm_alloc(4 * WBY), guard);
    submit(0);
    wait_done();
    // command 1, image B over A in place, command 2, then both outputs out
    db = b.to_bits();
    chk.from_bits(db);
    if (!chk.wait_prev) ri_log::error("wt_reload: command 2's descriptor has wait_prev = 0");
    if (chk.wt_base != a.wt_base || chk.wt_tiles != a.wt_tiles ||
        chk.wt_val_bytes != a.wt_val_bytes)
      ri_log::error("wt_reload: command 2's image fields differ from command 1's");
    ri_log::info($sformatf("wt_reload command 1 tag %04h %s", a.tag, a.sprint()));
    ri_log::info($sformatf("wt_reload command 2 tag %04h %s", b.tag, b.sprint()));
    add(a.to_bits());
    load_blob(b.wt_base, img_b);
    add(db);
    store_blob(a.out_base, out_n);
    store_blob(b.out_base, out_n);
    submit();
    wait_done();
  endtask

  virtual task body();
    for (int r = 0; r < rounds; r++) round(r);
  endtask
endclass
