// ri_test_int4_lib: helpers of the INT4 top-level tests, written from the formats chapter
// (INT4 weights, Scale table) and the dataflow chapter (Loop nest INT4, Weight groups).
// ri_int4_img reads an INT4 BBCSR image back from external memory (pointers, headers,
// column indices, nibbles), so a test knows its stored tiles, counts and values without
// the encoder, patches it there before the load, and derives from it and the layer what
// the chapters fix: the K-slice width, the group-end K-slices, the number of group ends
// and of null tiles a resident layer must produce, and the group-end cases (coverage).
// ri_int4_probe watches the accumulator's group stream (ri_tb_top.u_dut.accg_*: the
// scheduler's o_acc_grp) and the decoder's scratchpad read grants (SPM_P_WMETA,
// SPM_P_WVAL0/1) through hierarchical references: it counts group ends with and without
// valid slots, measures the distance between two group ends of one (bank, entry), flags
// a group of an entry in the cycle after its group end (the dataflow chapter forbids it)
// and records where the operand type of the group stream changes (command overlap).
class ri_int4_img;
  typedef struct {
    int        b;      // block row
    int        pos;    // position in the block row
    int        col;    // tile column
    bit [15:0] pat;
    int        cnt;
    int        hoff;   // header offset in the image
    int        coff;   // column-index offset
    int        voff;   // offset of the first value byte in the image
  } tile_s;

  longint ea;          // external address of the image
  int     br;
  int     kc;
  int     ntiles;
  int     vbytes;
  int     v0;          // offset of the value array
  tile_s  t[$];
  int     row_first[];  // index in t of each block row's first tile
  int     row_n[];
  byte    wv[int];      // decoded weight of (m, k) at key m * kc * 4 + k (stored elements)

  // Reads the image of layer l (wt_tiles, wt_val_bytes, br, kc) at external address a.
  function void read(ri_sparse_mem mem, ri_layer l, longint a);
    int p0;
    ea = a;
    br = l.br();
    kc = l.kc();
    ntiles = l.wt_tiles;
    vbytes = l.wt_val_bytes;
    v0 = ri_bbcsr::val_off(br, ntiles);
    t.delete();
    wv.delete();
    row_first = new[br];
    row_n = new[br];
    for (int b = 0; b < br; b++) begin
      int ti = int'(mem.rd32(a + 8 * b));
      int te = int'(mem.rd32(a + 8 * (b + 1)));
      int vo = int'(mem.rd32(a + 8 * b + 4));
      row_first[b] = t.size();
      row_n[b] = te - ti;
      for (int i = ti; i < te; i++) begin
        tile_s x;
        bit [31:0] h = mem.rd32(a + ri_bbcsr::hdr_off(br) + 4 * i);
        x.b = b;
        x.pos = i - ti;
        x.hoff = ri_bbcsr::hdr_off(br) + 4 * i;
        x.coff = ri_bbcsr::col_off(br, ntiles) + 2 * i;
        x.col = {mem.rd(a + x.coff + 1), mem.rd(a + x.coff)};
        x.pat = h[15:0];
        x.cnt = h[31:16];
        x.voff = v0 + vo;
        vo += (x.cnt + 1) / 2;
        t.push_back(x);
        p0 = 0;
        for (int e = 0; e < 16; e++)
          if (x.pat[15-e]) begin
            bit [7:0] byt = mem.rd(a + x.voff + p0 / 2);
            bit [3:0] nib = (p0 % 2) ? byt[7:4] : byt[3:0];
            wv[(4 * b + e / 4) * kc * 4 + 4 * x.col + e % 4] = byte'(signed'(nib));
            p0++;
          end
      end
    end
  endfunction

  // Stored element (m, k): present in the image (a stored zero nibble counts).
  function bit stored(int m, int k);
    return wv.exists(m * kc * 4 + k);
  endfunction

  function int n_odd();
    int n = 0;
    foreach (t[i]) if (t[i].cnt % 2) n++;
    return n;
  endfunction

  // Writes bytes into the external image (both memories, before the load).
  static function void patch(ri_env env, longint a, byte unsigned b[]);
    env.put_ext(a, b);
  endfunction

  // ---------------------------------------------------------------- loop nest (INT4)
  // Tile columns per K-slice: min(G/4, WIN_CH/4) with INT8 activations, min(G/4,
  // WIN_CH/8) with BF16 activations.
  static function int ks_cols(ri_layer l);
    int w = (l.dtype == DT_BF16) ? CFG.WIN_CH / 8 : CFG.WIN_CH / 4;
    return (l.gsize() / 4 < w) ? l.gsize() / 4 : w;
  endfunction

  // Tile columns of weight group g: [g*G/4, min((g+1)*G/4, KC)).
  static function void grp_cols(ri_layer l, int g, output int c0, output int c1);
    c0 = g * l.gsize() / 4;
    c1 = (g + 1) * l.gsize() / 4;
    if (c1 > l.kc()) c1 = l.kc();
  endfunction

  // Tile columns of the group-end K-slice of group g (its last K-slice).
  static function void gend_cols(ri_layer l, int g, output int s0, output int s1);
    int c0;
    int c1;
    int ks = ks_cols(l);
    grp_cols(l, g, c0, c1);
    s0 = (c1 - 1) / ks * ks;
    s1 = s0 + ks;
    if (s1 > l.kc()) s1 = l.kc();
  endfunction

  function bit has_tile(int b, int c0, int c1);
    for (int i = row_first[b]; i < row_first[b] + row_n[b]; i++)
      if (t[i].col >= c0 && t[i].col < c1) return 1;
    return 0;
  endfunction

  // Channel m has a stored element in group g.
  function bit ch_in_grp(ri_layer l, int m, int g);
    int k0 = g * l.gsize();
    int k1 = k0 + l.gsize();
    if (k1 > l.kdim()) k1 = l.kdim();
    for (int k = k0; k < k1; k++) if (stored(m, k)) return 1;
    return 0;
  endfunction

  // Pixel groups of the layer (NUM_LANES pixels each).
  static function int n_pg(ri_layer l);
    return (l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES;
  endfunction

  // Group ends a resident non-depthwise layer produces (every block row of every gend
  // job closes its group: one per pixel group, block row and weight group), and the null
  // tiles among them (block rows without a tile in the group-end K-slice).
  function void exp_gends(ri_layer l, output int n_all, output int n_null);
    n_null = 0;
    for (int g = 0; g < l.ngroups(); g++) begin
      int s0;
      int s1;
      gend_cols(l, g, s0, s1);
      for (int b = 0; b < br; b++) if (!has_tile(b, s0, s1)) n_null++;
    end
    n_all = n_pg(l) * br * l.ngroups();
    n_null *= n_pg(l);
  endfunction

  // Depthwise: the group ends at least required (every block row with a tile in a group
  // must see that group's end), per pixel group.
  function int min_gends(ri_layer l);
    int n = 0;
    for (int g = 0; g < l.ngroups(); g++) begin
      int c0;
      int c1;
      grp_cols(l, g, c0, c1);
      for (int b = 0; b < br; b++) if (has_tile(b, c0, c1)) n++;
    end
    return n * n_pg(l);
  endfunction

  // Group-end cases of the coverage read from the image: a fold in which a row of the
  // entry has no partial (W4A8: a block row without a stored element in the group
  // closes it through a null tile, non-depthwise; W4A16: also a row without an element
  // in a group its block row has), and a short last group (K not a multiple of G).
  function bit fold_absent(ri_layer l);
    bit dw = l.mode == MODE_DEPTHWISE;
    for (int g = 0; g < l.ngroups(); g++)
      for (int b = 0; b < br; b++) begin
        int np = 0;
        for (int r = 0; r < 4; r++) if (4 * b + r < l.out_c && ch_in_grp(l, 4 * b + r, g)) np++;
        if (np == 0 && !dw) return 1;
        if (np > 0 && np < 4 && l.dtype == DT_BF16) return 1;
      end
    return 0;
  endfunction

  static function bit short_last(ri_layer l);
    return l.kdim() % l.gsize() != 0;
  endfunction
endclass

class ri_int4_probe;
  typedef struct {
    longint t;
    bit     dtype;
    bit     int4;
  } chg_s;

  ri_env  env;
  bit     on;
  int     n_grp;        // groups seen on the accumulator's group stream
  int     n_int4;       // with grp.int4
  int     n_gend;       // group ends (one per closing group)
  int     n_gend_real;  // with valid slots
  int     n_gend_null;  // without valid slots (null tile)
  int     n_b2b;        // two group ends of one (bank, entry) exactly two cycles apart
  int     min_dist;     // smallest distance between two group ends of one (bank, entry)
  int     n_space_err;  // a group of a (bank, entry) in the cycle after its group end
  longint t_gend[int];  // last group-end cycle of each {bank, entry}
  longint n_rd[3];      // read grants of SPM_P_WMETA, SPM_P_WVAL0, SPM_P_WVAL1
  chg_s   chg[$];       // the first group with valid slots after each change of
                        // (dtype, int4)

  function new(ri_env e);
    env = e;
  endfunction

  function void clear();
    n_grp = 0;
    n_int4 = 0;
    n_gend = 0;
    n_gend_real = 0;
    n_gend_null = 0;
    n_b2b = 0;
    min_dist = 1 << 30;
    n_space_err = 0;
    t_gend.delete();
    foreach (n_rd[i]) n_rd[i] = 0;
    chg.delete();
  endfunction

  function longint wt_bytes();
    return (n_rd[0] + n_rd[1] + n_rd[2]) * WBY;
  endfunction

  task run();
    bit     prev_end = 0;   // the previous cycle closed a group end
    int     prev_key = -1;
    bit     have_kind = 0;
    bit     kind_dt;
    bit     kind_i4;
    longint cyc = 0;
    clear();
    forever begin
      @(posedge env.axi_vif.clk);
      cyc++;
      if (env.axi_vif.rst_n !== 1'b1 || !on) begin
        prev_end = 0;
        continue;
      end
      if (ri_tb_top.u_dut.spm_req_valid[SPM_P_WMETA] === 1'b1 &&
          ri_tb_top.u_dut.spm_req_ready[SPM_P_WMETA] === 1'b1) n_rd[0]++;
      if (ri_tb_top.u_dut.spm_req_valid[SPM_P_WVAL0] === 1'b1 &&
          ri_tb_top.u_dut.spm_req_ready[SPM_P_WVAL0] === 1'b1) n_rd[1]++;
      if (ri_tb_top.u_dut.spm_req_valid[SPM_P_WVAL1] === 1'b1 &&
          ri_tb_top.u_dut.spm_req_ready[SPM_P_WVAL1] === 1'b1) n_rd[2]++;
      if (ri_tb_top.u_dut.accg_valid === 1'b1) begin
        grp_t g = ri_tb_top.u_dut.accg_grp;
        int key = {g.bank, g.entry};
        bit slots = ri_tb_top.u_dut.accg_slot_valid != 0;
        // Sensor-hub BF16: a group spans its quad's cycles; the last one (qlast) closes it
        bit closes = !(slots && g.dtype && CFG.NUM_SLOTS < 32 && !g.qlast);
        n_grp++;
        if (g.int4) n_int4++;
        // groups with valid slots only: a marker group carries no operand
        if (slots && (!have_kind || kind_dt != g.dtype || kind_i4 != g.int4)) begin
          chg.push_back('{t: env.cycle(), dtype: g.dtype, int4: g.int4});
          have_kind = 1;
          kind_dt = g.dtype;
          kind_i4 = g.int4;
        end
        if (prev_end && key == prev_key) begin
          n_space_err++;
          if (n_space_err <= 5)
            ri_log::error($sformatf({"int4 probe: a group of bank %0d entry %0d in the cycle ",
                                     "after its group end (dataflow chapter, Weight groups: ",
                                     "Spacing)"}, g.bank, g.entry));
        end
        prev_end = 0;
        if (g.int4 && g.gend && closes) begin
          n_gend++;
          if (slots) n_gend_real++;
          else n_gend_null++;
          if (t_gend.exists(key)) begin
            longint d = cyc - t_gend[key];
            if (d < min_dist) min_dist = int'(d);
            if (d == 2) n_b2b++;
          end
          t_gend[key] = cyc;
          prev_end = 1;
          prev_key = key;
        end
      end else prev_end = 0;
    end
  endtask
endclass
