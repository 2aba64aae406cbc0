// ri_slot_groups: the INT8 slot-grouping rule of the compute dataflow chapter. A segment
// is the stream of non-zeros of one block row within one K-slice: its tiles in column
// order, each tile's non-zeros in bitmap order. A group takes the next NUM_SLOTS
// non-zeros; it closes when full or when the segment ends, so a tile may be split across
// two groups and groups never mix segments. Used for non-zero MAC counting, coverage and
// (later) the BF16 accumulation order.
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
endclass
