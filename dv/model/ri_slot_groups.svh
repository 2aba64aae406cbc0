// ri_slot_groups: the INT8 slot-grouping rule of the compute dataflow chapter. A segment
// is the stream of non-zeros of one block row within one K-slice: its tiles in column
// order, each tile's non-zeros in bitmap order. A group takes the next NUM_SLOTS
// non-zeros; it closes when full or when the segment ends, so a tile may be split across
// two groups and groups never mix segments. Used for non-zero MAC counting and coverage.
// The BF16 rule (slot grouping BF16) cuts a segment into quads (non-empty tile rows, in
// stream order: tile after tile, rows in increasing r) and a group takes the next quad
// plus the quad after it when that one has a different row (Vision-inference; Sensor-hub
// groups are single quads). It decides the order of every BF16 addition. The FP8 rule
// (slot grouping FP8) takes the quads of BF16 from one-byte values: a group takes the next
// quad and each following quad of the segment while its row differs from every quad
// already in the group, up to four (Vision-inference; Sensor-hub groups are single quads).
class ri_slot_groups;
  // Tiles of block row b whose column lies in [kc0, kc0 + ks): the segment.
  static function void segment(const ref ri_tile_s tiles[$], input int b, input int kc0,
                               input int ks, output ri_tile_s seg[$]);
    seg.delete();
    foreach (tiles[i])
      if (tiles[i].brow == b && tiles[i].col >= kc0 && tiles[i].col < kc0 + ks)
        seg.push_back(tiles[i]);
  endfunction

  // Groups of a segment: groups[g] holds the slots of group g in slot order.
  // n_split returns how many tiles were split across two groups.
  static function void groups(const ref ri_tile_s seg[$], input int nslots, input int kc0,
                              output ri_slot_s grp[$][$], output int n_split);
    ri_slot_s cur[$];
    grp.delete();
    n_split = 0;
    foreach (seg[t]) begin
      for (int i = 0; i < seg[t].count; i++) begin
        ri_slot_s s;
        int e = ri_bbcsr::elem_of(seg[t].pattern, i);
        s.val = seg[t].vals[i];
        s.row = e / 4;
        s.wcol = 4 * (seg[t].col - kc0) + e % 4;
        s.tile = t;
        s.pois = seg[t].vpois[i];
        cur.push_back(s);
        if (cur.size() == nslots) begin
          if (i != seg[t].count - 1) n_split++;
          grp.push_back(cur);
          cur.delete();
        end
      end
    end
    if (cur.size() != 0) grp.push_back(cur);
  endfunction

  // Quads of a segment in stream order; bytes: one-byte values (FP8) in w[c][7:0].
  static function void quads(const ref ri_tile_s seg[$], output ri_quad_s qs[$],
                             input bit bytes = 0);
    qs.delete();
    foreach (seg[t]) begin
      int vi = 0;
      ri_quad_s q[4];
      for (int r = 0; r < 4; r++) begin
        q[r].tile = t;
        q[r].col = seg[t].col;
        q[r].row = r;
        q[r].present = 0;
        for (int c = 0; c < 4; c++) begin
          q[r].w[c] = 0;
          q[r].wp[c] = 0;
        end
      end
      // values are stored in increasing element index 4r + c
      for (int e = 0; e < 16; e++) begin
        if (seg[t].pattern & (1 << (15 - e))) begin
          q[e / 4].present[e % 4] = 1'b1;
          q[e / 4].w[e % 4] = bytes ? {8'h0, 8'(seg[t].vals[vi])} : seg[t].bvals[vi];
          q[e / 4].wp[e % 4] = seg[t].vpois[vi];
          vi++;
        end
      end
      for (int r = 0; r < 4; r++) if (q[r].present != 0) qs.push_back(q[r]);
    end
  endfunction

  // BF16 groups of a segment: each holds one or two quads (two only in pair mode, the
  // Vision-inference array, and only when the second has a different row).
  static function void bf16_groups(const ref ri_tile_s seg[$], input bit pair,
                                   output ri_quad_s grp[$][$]);
    ri_quad_s qs[$];
    int i = 0;
    grp.delete();
    quads(seg, qs);
    while (i < qs.size()) begin
      ri_quad_s g[$];
      g.push_back(qs[i]);
      if (pair && i + 1 < qs.size() && qs[i + 1].row != qs[i].row) begin
        g.push_back(qs[i + 1]);
        i += 2;
      end else i += 1;
      grp.push_back(g);
    end
  endfunction

  // FP8 groups of a segment: up to max_quads quads (4 Vision-inference, 1 Sensor-hub) of
  // pairwise different rows, taken in stream order; a group closes at the first quad
  // whose row it already holds.
  static function void fp8_groups(const ref ri_tile_s seg[$], input int max_quads,
                                  output ri_quad_s grp[$][$]);
    ri_quad_s qs[$];
    int i = 0;
    grp.delete();
    quads(seg, qs, 1);
    while (i < qs.size()) begin
      ri_quad_s g[$];
      bit [3:0] rows = 0;
      while (i < qs.size() && g.size() < max_quads && !rows[qs[i].row]) begin
        rows[qs[i].row] = 1'b1;
        g.push_back(qs[i]);
        i++;
      end
      grp.push_back(g);
    end
  endfunction
endclass
