// ri_bbcsr: encoder and decoder of the BBCSR weight image (formats chapter, weight image).
// encode() builds the image bytes from a matrix (INT8: one byte per value; BF16: two bytes,
// little-endian; INT4: two values per byte, low nibble first, each tile's values starting
// on a byte boundary, so a tile takes ceil(count/2) bytes and value offsets count bytes);
// dense stores every tile with pattern 0xFFFF. decode() reads an image
// from a scratchpad byte array the way the weight stream decoder must, runs the format
// checks in the order the items are read (pointers of a block row, then each tile's header
// and column index) and returns the tiles.
class ri_bbcsr;
  // Image offsets for a given block-row count and tile count.
  static function int hdr_off(int br);
    return 8 * (br + 1);
  endfunction
  static function int col_off(int br, int tiles);
    return hdr_off(br) + 4 * tiles;
  endfunction
  static function int val_off(int br, int tiles);
    return (col_off(br, tiles) + 2 * tiles + 3) / 4 * 4;
  endfunction

  // Builds the image. Returns the bytes, the stored tile count and value byte count.
  // dw_cp > 0 marks a depthwise matrix (Cp channels per tap): dense then stores every
  // diagonal element (k = tap*Cp + m) and no off-diagonal tile.
  static function void encode(ri_wmat wm, bit dense, output byte unsigned img[],
                              output int tiles, output int val_bytes, input int dw_cp = 0);
    int br = wm.block_rows();
    int kc = wm.tile_cols();
    int t_brow[$];
    int t_col[$];
    int t_pat[$];
    byte t_vals[$];
    int ptr_tile[];
    int ptr_val[];
    int vo;
    int p_hdr;
    int p_col;
    int p_val;
    ptr_tile = new[br + 1];
    ptr_val = new[br + 1];
    for (int b = 0; b < br; b++) begin
      ptr_tile[b] = t_brow.size();
      ptr_val[b] = t_vals.size();
      for (int c = 0; c < kc; c++) begin
        int pat = 0;
        for (int e = 0; e < 16; e++) begin
          int r = 4 * b + e / 4;
          int k = 4 * c + e % 4;
          bit on = wm.nz(r, k);
          if (dense && dw_cp == 0) on = 1;
          if (dense && dw_cp > 0 && r < wm.m && k % dw_cp == r) on = 1;
          if (on) pat |= 1 << (15 - e);
        end
        if (pat == 0) continue;
        t_brow.push_back(b);
        t_col.push_back(c);
        t_pat.push_back(pat);
        if (wm.is_int4) begin
          // nibbles in bitmap order, two per byte, low nibble first; an odd count leaves
          // the last high nibble zero
          int n = 0;
          byte unsigned cur = 0;
          for (int e = 0; e < 16; e++) begin
            if (pat & (1 << (15 - e))) begin
              byte v = wm.get(4 * b + e / 4, 4 * c + e % 4);
              if (n % 2 == 0) cur = 8'(v) & 8'h0F;
              else begin
                cur |= (8'(v) & 8'h0F) << 4;
                t_vals.push_back(byte'(cur));
              end
              n++;
            end
          end
          if (n % 2 == 1) t_vals.push_back(byte'(cur));
          continue;
        end
        for (int e = 0; e < 16; e++) begin
          if (pat & (1 << (15 - e))) begin
            if (wm.bf16) begin
              bit [15:0] v = wm.get16(4 * b + e / 4, 4 * c + e % 4);
              t_vals.push_back(byte'(v[7:0]));
              t_vals.push_back(byte'(v[15:8]));
            end else t_vals.push_back(wm.get(4 * b + e / 4, 4 * c + e % 4));
          end
        end
      end
    end
    tiles = t_brow.size();
    val_bytes = t_vals.size();
    ptr_tile[br] = tiles;
    ptr_val[br] = val_bytes;
    p_hdr = hdr_off(br);
    p_col = col_off(br, tiles);
    p_val = val_off(br, tiles);
    img = new[(p_val + val_bytes + 3) / 4 * 4];
    foreach (img[i]) img[i] = 0;
    for (int b = 0; b <= br; b++) begin
      for (int i = 0; i < 4; i++) begin
        img[8 * b + i] = 8'(ptr_tile[b] >> (8 * i));
        img[8 * b + 4 + i] = 8'(ptr_val[b] >> (8 * i));
      end
    end
    for (int t = 0; t < tiles; t++) begin
      int cnt = $countones(t_pat[t]);
      img[p_hdr + 4 * t + 0] = 8'(t_pat[t]);
      img[p_hdr + 4 * t + 1] = 8'(t_pat[t] >> 8);
      img[p_hdr + 4 * t + 2] = 8'(cnt);
      img[p_hdr + 4 * t + 3] = 8'(cnt >> 8);
      img[p_col + 2 * t + 0] = 8'(t_col[t]);
      img[p_col + 2 * t + 1] = 8'(t_col[t] >> 8);
    end
    foreach (t_vals[i]) img[p_val + i] = t_vals[i];
  endfunction

  static function int rd32(const ref byte unsigned mem[], input longint a);
    return {mem[a + 3], mem[a + 2], mem[a + 1], mem[a]};
  endfunction

  static function int rd16(const ref byte unsigned mem[], input longint a);
    return {16'h0, mem[a + 1], mem[a]};
  endfunction

  // Poison of the scratchpad lanes holding bytes [a, a + n).
  static function bit pois_of(const ref bit pois[], input longint a, input int n);
    for (longint l = a & ~longint'(7); l < a + n; l += 8)
      for (int j = 0; j < 8; j++) if (pois[l + j]) return 1;
    return 0;
  endfunction

  static function ri_fmt_err_s fmt_err(int check, int brow, int tpos, longint addr);
    return '{fail: 1, check: check, brow: brow, tpos: tpos, addr: addr};
  endfunction

  // Decodes the image at base. tiles_out holds the stored tiles of every block row in
  // stream order. On a format failure err.fail is set and decoding stops. bf16 selects
  // two-byte values (bvals; VAL_BYTES compares the counts with half the offset difference).
  // int4 selects nibbles (it takes precedence over bf16): tile t's values start at byte
  // v0 + the sum of ceil(count/2) over the row's earlier tiles, value i is nibble i % 2 of
  // byte i / 2 (a padding nibble is ignored), sign-extended into vals and converted
  // exactly into bvals; VAL_BYTES compares the sum of ceil(count/2) with the difference.
  // The checks follow the weight stream decoder chapter (Format checks), in its priority
  // order and with its addresses, in block-row order (one K-slice):
  // * pointer p, as it is loaded (pointer b+1 before the tiles of block row b): POISON
  //   (either half), PTR_BOUND, PTR_ORDER (below pointer p-1), and VAL_BYTES of block row
  //   p-1 when it is empty but its offsets differ; block row p (p-1 for that VAL_BYTES),
  //   position 0, address of pointer p;
  // * the first column of block row b, as it is loaded: POISON, COL_RANGE; position 0,
  //   column address;
  // * each tile: POISON of the header or of the column word, POPCOUNT, ZERO_COUNT,
  //   COL_RANGE, COL_ORDER, and VAL_BYTES after the last tile of the row; the header
  //   address for POISON of the header, POPCOUNT, ZERO_COUNT and VAL_BYTES, the column
  //   address otherwise.
  // With several K-slices the decoder streams every block row's first K-slice before any
  // second one, so of two failures in different K-slices the block may report the other
  // one first; the model reports the first in block-row order.
  static function void decode(const ref byte unsigned mem[], const ref bit pois[],
                              input longint base, input int br, input int kc,
                              input int tiles, input int val_bytes,
                              output ri_tile_s tiles_out[$], output ri_fmt_err_s err,
                              input bit bf16 = 0, input bit int4 = 0);
    int eb = int4 ? 0 : bf16 ? 2 : 1;  // bytes per value, 0 for INT4 (half a byte)
    longint ph = base + hdr_off(br);
    longint pc = base + col_off(br, tiles);
    longint pv = base + val_off(br, tiles);
    int pt[];
    int pvo[];
    err = '{fail: 0, check: 0, brow: 0, tpos: 0, addr: 0};
    tiles_out.delete();
    pt = new[br + 1];
    pvo = new[br + 1];
    for (int p = 0; p <= br; p++) begin
      longint pa = base + 8 * p;
      pt[p] = rd32(mem, pa);
      pvo[p] = rd32(mem, pa + 4);
      // pointer p is loaded before the tiles of block row p-1
      if (pois_of(pois, pa, 8)) err = fmt_err(FMT_POISON, p, 0, pa);
      else if (pt[p] < 0 || pt[p] > tiles || pvo[p] < 0 || pvo[p] > val_bytes)
        err = fmt_err(FMT_PTR_BOUND, p, 0, pa);
      else if (p >= 1 && (pt[p] < pt[p - 1] || pvo[p] < pvo[p - 1]))
        err = fmt_err(FMT_PTR_ORDER, p, 0, pa);
      else if (p >= 1 && pt[p] == pt[p - 1] && pvo[p] != pvo[p - 1])
        err = fmt_err(FMT_VAL_BYTES, p - 1, 0, pa);
      if (err.fail) return;
      if (p == 0) continue;
      // the first column of block row p-1, loaded with its pointers
      if (pt[p] > pt[p - 1]) begin
        longint ca = pc + 2 * pt[p - 1];
        if (pois_of(pois, ca, 2)) err = fmt_err(FMT_POISON, p - 1, 0, ca);
        else if (rd16(mem, ca) >= kc) err = fmt_err(FMT_COL_RANGE, p - 1, 0, ca);
        if (err.fail) return;
      end
      decode_row(mem, pois, p - 1, pt[p - 1], pt[p], pvo[p - 1], pvo[p], ph, pc, pv, kc, eb,
                 tiles_out, err);
      if (err.fail) return;
    end
  endfunction

  // Checks of the tiles of block row b (t0, t1, v0, v1: its pointers). eb: bytes per value
  // (1 INT8, 2 BF16, 0 INT4 nibbles).
  static function void decode_row(const ref byte unsigned mem[], const ref bit pois[],
                                  input int b, input int t0, input int t1, input int v0,
                                  input int v1, input longint ph, input longint pc,
                                  input longint pv, input int kc, input int eb,
                                  ref ri_tile_s tiles_out[$], output ri_fmt_err_s err);
    int prev_col = -1;
    int vsum = 0;  // bytes of the row's values so far
    err = '{fail: 0, check: 0, brow: 0, tpos: 0, addr: 0};
    for (int t = t0; t < t1; t++) begin
      ri_tile_s ts;
      longint ha = ph + 4 * t;
      longint ca = pc + 2 * t;
      int hdr = rd32(mem, ha);
      ts.brow = b;
      ts.col = rd16(mem, ca);
      ts.pattern = hdr & 16'hFFFF;
      ts.count = (hdr >> 16) & 16'hFFFF;
      ts.hdr_addr = int'(ha);
      ts.val_off = v0 + vsum;
      if (pois_of(pois, ha, 4)) err = fmt_err(FMT_POISON, b, t - t0, ha);
      else if (pois_of(pois, ca, 2)) err = fmt_err(FMT_POISON, b, t - t0, ca);
      else if ($countones(ts.pattern) != ts.count)
        err = fmt_err(FMT_POPCOUNT, b, t - t0, ha);
      else if (ts.count == 0) err = fmt_err(FMT_ZERO_COUNT, b, t - t0, ha);
      else if (ts.col >= kc) err = fmt_err(FMT_COL_RANGE, b, t - t0, ca);
      else if (ts.col <= prev_col) err = fmt_err(FMT_COL_ORDER, b, t - t0, ca);
      if (err.fail) return;
      prev_col = ts.col;
      for (int i = 0; i < 16; i++) begin
        ts.vals[i] = 0;
        ts.bvals[i] = 0;
        ts.vpois[i] = 0;
      end
      for (int i = 0; i < ts.count && eb == 0; i++) begin
        longint va = pv + ts.val_off + i / 2;
        bit [3:0] nb = (i % 2 == 0) ? mem[va][3:0] : mem[va][7:4];
        ts.vals[i] = byte'(signed'(nb));
        ts.bvals[i] = ri_fp::bf_of_int(int'(signed'(nb)));
        for (int j = 0; j < 8; j++) ts.vpois[i] |= pois[va / 8 * 8 + j];
      end
      for (int i = 0; i < ts.count && eb != 0; i++) begin
        for (int h = 0; h < eb; h++) begin
          longint va = pv + ts.val_off + eb * i + h;
          longint lane;
          if (h == 0) ts.vals[i] = byte'(mem[va]);
          ts.bvals[i][8*h +: 8] = mem[va];
          // one poison bit per 64-bit scratchpad lane
          lane = va / 8 * 8;
          for (int j = 0; j < 8; j++) ts.vpois[i] |= pois[lane + j];
        end
      end
      vsum += (eb == 0) ? (ts.count + 1) / 2 : eb * ts.count;
      tiles_out.push_back(ts);
      if (t == t1 - 1 && vsum != v1 - v0) begin
        err = fmt_err(FMT_VAL_BYTES, b, t - t0, ha);
        return;
      end
    end
  endfunction

  // Element (r, c) of the tile is present when pattern bit 15 - (4r + c) is set; returns
  // the element index (4r + c) of the i-th stored value.
  static function int elem_of(int pattern, int i);
    int n = 0;
    for (int e = 0; e < 16; e++) begin
      if (pattern & (1 << (15 - e))) begin
        if (n == i) return e;
        n++;
      end
    end
    return -1;
  endfunction
endclass
