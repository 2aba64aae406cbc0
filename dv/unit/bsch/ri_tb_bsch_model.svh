// ri_tb_bsch_model: the INT8 slot-grouping rule, written from the bitmap scheduler
// chapter (Priority encoders, Slot packing) and the dataflow chapter (Slot grouping).
// Element e = 4r + c of a tile is present when pattern bit 15 - e is set; the j-th
// non-zero (ascending e) carries vals[j], its own poison poison[j] (weight stream decoder
// chapter, Tile fields; compute dataflow chapter, Poison: a product is poisoned when its
// weight value is, whatever the other values of its tile), row tag r and window column
// 4 * tcol + c. A
// segment is the non-zeros of one block row in one K-slice, tile after tile; a group
// takes the next NUM_SLOTS of them and closes when full or when the seg_last tile's last
// non-zero is taken, never for timing. The closing group of a segment carries the
// seg_last tile's job_last and pg_last; a null tile (count 0) makes a marker group with
// no valid slot. Tiles are pushed in stream order, independent of when they are sent.
// INT4 (int4, dataflow chapter, Weight groups (INT4); numerics chapter, INT4 weights):
// grouping as INT8 or BF16; each value is the nibble vals[j][3:0] as the INT8 value
// (W4A8) or the exact BF16 value (W4A16, from the binary64 encoding of the integer);
// every group carries int4; the group closing a seg_last && gend tile (a null one too)
// carries gend and the record rec set before the push (scale, sc_poison); a group whose
// predecessor in stream order is a gend group of the same bank and entry is dep (gdep).
// FP8 (f8, dataflow chapter, Slot grouping (FP8)): quads as for BF16, one-byte values;
// Vision-inference: a group takes the next quad and each following quad of the segment
// while its row differs from every quad already in the group, up to four; quad q position
// c on FP8 slot 4q + c, carried on INT8 slot index 8q + 2c. Sensor-hub: a group is one
// quad issued as its halves h (positions 2h, 2h + 1 on FP8 slots 0, 1: INT8 indices 0, 2),
// a half without non-zeros takes no cycle, bpos = 2h, qlast on the quad's last half; the
// last half of the segment's last quad carries job_last and pg_last. Every group carries
// fp8 with dtype INT8 and the layer's act_e5m2 and wt_e5m2.
class ri_tb_bsch_model;
  logic            dtype;      // layer dtype, carried by every group
  ri_tb_bsch_grp   open;       // group being filled, null when none
  ri_tb_bsch_grp   out[$];     // closed groups, in order
  int unsigned     next_id;
  int unsigned     first_gid;  // group holding the first non-zero of the last tile pushed
  string           err;        // first inconsistency of the stream (a generator fault)
  // statistics
  int unsigned     n_split;    // tiles whose non-zeros went to two or more groups
  int unsigned     n_full;     // groups closed full
  int unsigned     n_part;     // groups closed by the segment end with 1..S-1 slots
  int unsigned     n_marker;
  int unsigned     n_pois;     // poisoned slots
  int unsigned     n_mixclean; // clean slots from tiles with a poisoned value
  // FP8
  bit              f8;
  logic            act_e5m2;
  logic            wt_e5m2;
  int unsigned     n_f8q[5];   // FP8 groups by quad count (Vision-inference)
  int unsigned     n_f8h2;     // Sensor-hub FP8 quads issued as two halves
  // INT4
  bit              int4;
  wsc_t            rec;        // scale record of the next seg_last && gend tile
  bit              last_gend;  // the last group closed is a gend group
  logic            last_bank;
  logic [7:0]      last_entry;
  int unsigned     n_gend;     // gend groups
  int unsigned     n_gend_mk;  // of those: from a null tile
  int unsigned     n_gdep;     // groups spaced after a gend group of their entry
  int unsigned     n_scp;      // gend groups with a poisoned scale record

  function new();
    dtype = DT_INT8;
    open = null;
    next_id = 0;
    first_gid = 0;
    err = "";
    n_split = 0;
    n_full = 0;
    n_part = 0;
    n_marker = 0;
    n_pois = 0;
    n_mixclean = 0;
    prev_ok = 1'b0;
    seg_no = 0;
    n_two = 0;
    n_same_row = 0;
    n_dep = 0;
    int4 = 1'b0;
    f8 = 1'b0;
    act_e5m2 = 1'b0;
    wt_e5m2 = 1'b0;
    foreach (n_f8q[i]) n_f8q[i] = 0;
    n_f8h2 = 0;
    rec = '0;
    last_gend = 1'b0;
    n_gend = 0;
    n_gend_mk = 0;
    n_gdep = 0;
    n_scp = 0;
  endfunction

  // INT4 weight value: W4A8 the INT8 value of the nibble, W4A16 its BF16 value
  static function logic [15:0] w4_value(input logic [3:0] nib, input bit bf);
    int          v;
    logic [63:0] d;
    v = int'($signed(nib));
    if (!bf) return {8'h00, 8'(v)};
    if (v == 0) return 16'h0000;
    d = $realtobits(real'(v));
    return {d[63], 8'(int'(d[62:52]) - 1023 + 127), d[51:45]};
  endfunction

  function logic [15:0] value(input tile_t t, input int unsigned j);
    if (int4) return w4_value(t.vals[j][3:0], dtype == DT_BF16);
    return t.vals[j];
  endfunction

  function void set_gend(input ri_tb_bsch_grp g);
    g.grp.gend      = 1'b1;
    g.grp.scale     = rec.scale;
    g.grp.sc_poison = rec.poison;
    n_gend++;
    if (g.grp.marker) n_gend_mk++;
    if (rec.poison) n_scp++;
  endfunction

  // every closed group leaves through here: INT4 spacing after a gend group
  function void emit(input ri_tb_bsch_grp g);
    if (int4 && last_gend && last_bank == g.grp.bank && last_entry == g.grp.entry) begin
      g.dep  = 1'b1;
      g.gdep = 1'b1;
      n_gdep++;
    end
    last_gend  = g.grp.gend;
    last_bank  = g.grp.bank;
    last_entry = g.grp.entry;
    out.push_back(g);
  endfunction

  // element indices of the non-zeros of a pattern, in ascending element order
  static function int unsigned encode(input logic [15:0] pat, output int unsigned elem[16]);
    int unsigned n;
    n = 0;
    for (int e = 0; e < 16; e++) elem[e] = 0;
    for (int e = 0; e < 16; e++) begin
      if (pat[15-e]) begin
        elem[n] = e;
        n++;
      end
    end
    return n;
  endfunction

  // a flush or reset drops the open group; the stream restarts with a new segment
  function void clear();
    open = null;
    out.delete();
    prev_ok = 1'b0;
    last_gend = 1'b0;
    seg_no++;
  endfunction

  // ---------------------------------------------------------------- BF16
  // Dataflow chapter, Slot grouping (BF16). A quad is one non-empty row r of a tile, its
  // non-zeros in column positions c (element 4r + c, value j in bitmap order). Vision-
  // inference: a group takes the next quad of the segment and the quad after it only when
  // that one is of the same segment and another row; quad q position c sits on slot
  // 16q + 4c. Sensor-hub: one item per non-zero on slot 0 with bpos = c, qlast on the
  // last non-zero of the row. The group holding the seg_last tile's last non-zero carries
  // its job_last and pg_last. dep (FP32 spacing): Vision-inference, same bank and entry
  // as the group before it and a common row; Sensor-hub, a one-product quad with the row,
  // entry and bank of the quad before it; a marker clears the comparison.
  bit              prev_ok;     // a group (not a marker) precedes in this stream
  grp_t            prev_g;
  logic [3:0]      prev_rows;
  int unsigned     seg_no;
  int unsigned     n_two;       // two-quad groups
  int unsigned     n_same_row;  // groups closed with one quad because the next quad has its row
  int unsigned     n_dep;

  function void bf_close(input ri_tb_bsch_grp g);
    if (!SENSOR) begin
      g.dep = prev_ok && prev_g.bank == g.grp.bank && prev_g.entry == g.grp.entry &&
              (prev_rows & g.rows) != 0;
    end
    if (g.dep) n_dep++;
    if (g.grp.marker) prev_ok = 1'b0;
    else if (!SENSOR || g.grp.qlast) begin
      prev_ok   = 1'b1;
      prev_g    = g.grp;
      prev_rows = g.rows;
    end
    for (int s = 16; s < S; s++) begin
      if (g.vm[s]) begin
        n_two++;
        break;
      end
    end
    emit(g);
  endfunction

  function void bf_push(input tile_t t);
    logic [15:0]   vp;
    int unsigned   n;
    int unsigned   elem[16];
    int unsigned   j;
    int unsigned   r;
    int unsigned   q;
    int unsigned   idx;
    int unsigned   first_j;
    ri_tb_bsch_grp g;
    vp = 16'(t.poison);
    n = encode(t.pattern, elem);
    if (n != int'(t.count) && err == "")
      err = $sformatf("tile count %0d, pattern %h has %0d bits", t.count, t.pattern, n);
    if (n == 0) begin
      if (!t.seg_last && err == "") err = "null tile without seg_last";
      if (open != null) begin
        bf_close(open);
        open = null;
      end
      g = new_grp(t);
      g.bf           = 1'b1;
      g.seg          = seg_no;
      g.grp.job_last = t.job_last;
      g.grp.pg_last  = t.pg_last;
      g.grp.marker   = 1'b1;
      if (t.gend) set_gend(g);
      bf_close(g);
      n_marker++;
      first_gid = g.id;
      seg_no++;
      return;
    end
    j = 0;
    first_gid = (open != null) ? open.id : next_id;
    while (j < n) begin
      r = elem[j] >> 2;
      first_j = j;
      if (SENSOR) begin
        // one item per non-zero of the row
        while (j < n && (elem[j] >> 2) == r) begin
          g = new_grp(t);
          g.bf       = 1'b1;
          g.seg      = seg_no;
          g.n        = 1;
          g.vm[0]    = 1'b1;
          g.wt[0]    = value(t, j);
          g.pois[0]  = vp[j];
          g.row[0]   = 2'(r);
          g.kcol[0]  = KW'(4 * int'(t.tcol) + int'(elem[j] & 3));
          g.rows[r]  = 1'b1;
          g.grp.bpos = 2'(elem[j] & 3);
          g.grp.qlast = (j + 1 == n) || ((elem[j+1] >> 2) != r);
          g.dep = g.grp.qlast && j == first_j && prev_ok && prev_g.bank == t.bank &&
                  prev_g.entry == t.entry && prev_rows[r];
          if (t.seg_last && j + 1 == n) begin
            g.grp.job_last = t.job_last;
            g.grp.pg_last  = t.pg_last;
            if (t.gend) set_gend(g);
          end
          if (vp[j]) n_pois++;
          else if (vp != 0) n_mixclean++;
          bf_close(g);
          j++;
        end
      end else begin
        if (open != null && open.rows[r]) begin
          // the next quad has the open group's row: the group closes with one quad
          n_same_row++;
          bf_close(open);
          open = null;
        end
        q = 0;
        if (open == null) begin
          open = new_grp(t);
          open.bf  = 1'b1;
          open.seg = seg_no;
        end else begin
          q = 1;
        end
        while (j < n && (elem[j] >> 2) == r) begin
          idx = 16 * q + 4 * (elem[j] & 3);
          open.vm[idx]   = 1'b1;
          open.wt[idx]   = value(t, j);
          open.pois[idx] = vp[j];
          open.row[idx]  = 2'(r);
          open.kcol[idx] = KW'(4 * int'(t.tcol) + int'(elem[j] & 3));
          open.n++;
          if (vp[j]) n_pois++;
          else if (vp != 0) n_mixclean++;
          j++;
        end
        open.rows[r] = 1'b1;
        if (t.seg_last && j == n) begin
          open.grp.job_last = t.job_last;
          open.grp.pg_last  = t.pg_last;
          if (t.gend) set_gend(open);
        end
        if (q == 1 || (t.seg_last && j == n)) begin
          bf_close(open);
          open = null;
        end
      end
    end
    if (t.seg_last) seg_no++;
  endfunction

  function ri_tb_bsch_grp new_grp(input tile_t t);
    ri_tb_bsch_grp g;
    g = new(next_id);
    next_id++;
    g.grp.buf_id   = t.buf_id;
    g.grp.bank     = t.bank;
    g.grp.entry    = t.entry;
    g.grp.job_last = 1'b0;
    g.grp.pg_last  = 1'b0;
    g.grp.dtype    = dtype;
    g.grp.marker   = 1'b0;
    g.grp.int4     = int4;
    g.grp.fp8      = f8;
    g.grp.act_e5m2 = f8 ? act_e5m2 : 1'b0;
    g.grp.wt_e5m2  = f8 ? wt_e5m2 : 1'b0;
    g.f8           = f8;
    return g;
  endfunction

  // ---------------------------------------------------------------- FP8
  function void f8_close(input ri_tb_bsch_grp g);
    int unsigned nq;
    nq = 0;
    for (int r = 0; r < 4; r++) if (g.rows[r]) nq++;
    if (!SENSOR && !g.grp.marker) n_f8q[nq]++;
    bf_close(g);
  endfunction

  function void f8_push(input tile_t t);
    logic [15:0]   vp;
    int unsigned   n;
    int unsigned   elem[16];
    int unsigned   j;
    int unsigned   r;
    int unsigned   q;
    int unsigned   idx;
    int unsigned   first_j;
    int unsigned   nh;
    logic [15:0]   vv;
    ri_tb_bsch_grp g;
    vp = 16'(t.poison);
    n = encode(t.pattern, elem);
    if (n != int'(t.count) && err == "")
      err = $sformatf("tile count %0d, pattern %h has %0d bits", t.count, t.pattern, n);
    if (n == 0) begin
      if (!t.seg_last && err == "") err = "null tile without seg_last";
      if (open != null) begin
        f8_close(open);
        open = null;
      end
      g = new_grp(t);
      g.bf           = 1'b1;
      g.seg          = seg_no;
      g.grp.job_last = t.job_last;
      g.grp.pg_last  = t.pg_last;
      g.grp.marker   = 1'b1;
      f8_close(g);
      n_marker++;
      first_gid = g.id;
      seg_no++;
      return;
    end
    j = 0;
    first_gid = (open != null) ? open.id : next_id;
    while (j < n) begin
      r = elem[j] >> 2;
      first_j = j;
      if (SENSOR) begin
        // one cycle per half with a non-zero; the halves of row r in order
        nh = 0;
        for (int h = 0; h < 2; h++) begin
          bit any;
          int unsigned j0;
          any = 1'b0;
          j0 = j;
          while (j < n && (elem[j] >> 2) == r && ((elem[j] & 3) >> 1) == h) begin
            any = 1'b1;
            j++;
          end
          if (!any) continue;
          nh++;
          g = new_grp(t);
          g.bf       = 1'b1;
          g.seg      = seg_no;
          for (int unsigned jj = j0; jj < j; jj++) begin
            int unsigned k;
            k = elem[jj] & 1;
            idx = 2 * k;
            g.vm[idx]   = 1'b1;
            vv          = value(t, jj);
            g.wt[idx]   = {8'h00, vv[7:0]};
            g.pois[idx] = vp[jj];
            g.row[idx]  = 2'(r);
            g.kcol[idx] = KW'(4 * int'(t.tcol) + int'(elem[jj] & 3));
            g.n++;
            if (vp[jj]) n_pois++;
            else if (vp != 0) n_mixclean++;
          end
          g.rows[r]   = 1'b1;
          g.grp.bpos  = 2'(2 * h);
          g.grp.qlast = (j == n) || ((elem[j] >> 2) != r);
          // a one-half quad right behind a quad of the same accumulator: spaced
          g.dep = g.grp.qlast && j0 == first_j && prev_ok && prev_g.bank == t.bank &&
                  prev_g.entry == t.entry && prev_rows[r];
          if (t.seg_last && j == n) begin
            g.grp.job_last = t.job_last;
            g.grp.pg_last  = t.pg_last;
          end
          f8_close(g);
        end
        if (nh == 2) n_f8h2++;
      end else begin
        if (open != null && open.rows[r]) begin
          n_same_row++;
          f8_close(open);
          open = null;
        end
        if (open == null) begin
          open = new_grp(t);
          open.bf  = 1'b1;
          open.seg = seg_no;
        end
        q = 0;
        for (int rr = 0; rr < 4; rr++) if (open.rows[rr]) q++;
        while (j < n && (elem[j] >> 2) == r) begin
          idx = 8 * q + 2 * (elem[j] & 3);
          open.vm[idx]   = 1'b1;
          vv             = value(t, j);
          open.wt[idx]   = {8'h00, vv[7:0]};
          open.pois[idx] = vp[j];
          open.row[idx]  = 2'(r);
          open.kcol[idx] = KW'(4 * int'(t.tcol) + int'(elem[j] & 3));
          open.n++;
          if (vp[j]) n_pois++;
          else if (vp != 0) n_mixclean++;
          j++;
        end
        open.rows[r] = 1'b1;
        if (t.seg_last && j == n) begin
          open.grp.job_last = t.job_last;
          open.grp.pg_last  = t.pg_last;
        end
        if (q == 3 || (t.seg_last && j == n)) begin
          f8_close(open);
          open = null;
        end
      end
    end
    if (t.seg_last) seg_no++;
  endfunction

  // push one tile; returns the number of the group that holds its last non-zero
  function int unsigned push(input tile_t t);
    if (f8) begin
      f8_push(t);
      return next_id - 1;
    end
    if (dtype == DT_BF16) begin
      bf_push(t);
      return next_id - 1;  // the newest group, closed or open, holds the last non-zero
    end
    return push_int8(t);
  endfunction

  function int unsigned push_int8(input tile_t t);
    logic [15:0]   vp;
    int unsigned   n;
    int unsigned   elem[16];
    int unsigned   last_id;
    int unsigned   k;
    int unsigned   groups_touched;
    ri_tb_bsch_grp g;
    vp = 16'(t.poison);
    n = encode(t.pattern, elem);
    if (n != int'(t.count) && err == "")
      err = $sformatf("tile count %0d, pattern %h has %0d bits", t.count, t.pattern, n);
    if (n == 0) begin
      if (!t.seg_last && err == "") err = "null tile without seg_last";
      if (open != null && err == "") err = "null tile inside a segment";
      g = new_grp(t);
      g.grp.job_last = t.job_last;
      g.grp.pg_last  = t.pg_last;
      g.grp.marker   = 1'b1;
      if (t.gend) set_gend(g);
      emit(g);
      n_marker++;
      first_gid = g.id;
      return g.id;
    end
    if (open != null && err == "" && (open.grp.entry != t.entry || open.grp.buf_id != t.buf_id ||
                                      open.grp.bank != t.bank))
      err = "segment changes entry, buffer or bank before its seg_last tile";
    groups_touched = 0;
    last_id = 0;
    for (int unsigned j = 0; j < n; j++) begin
      if (open == null) open = new_grp(t);
      if (j == 0) first_gid = open.id;
      if (j == 0 || open.n == 0) groups_touched++;
      k = open.n;
      open.wt[k]   = value(t, j);
      open.pois[k] = vp[j];
      open.row[k]  = 2'(elem[j] >> 2);
      open.kcol[k] = KW'(4 * int'(t.tcol) + int'(elem[j] & 3));
      open.n++;
      if (vp[j]) n_pois++;
      else if (vp != 0) n_mixclean++;
      last_id = open.id;
      if (open.n == S || (t.seg_last && j == n - 1)) begin
        if (t.seg_last && j == n - 1) begin
          open.grp.job_last = t.job_last;
          open.grp.pg_last  = t.pg_last;
          if (t.gend) set_gend(open);
        end
        if (open.n == S) n_full++;
        else n_part++;
        emit(open);
        open = null;
      end
    end
    if (groups_touched > 1) n_split++;
    return last_id;
  endfunction
endclass
