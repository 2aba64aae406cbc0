// ri_tb_wsd_img: a BBCSR weight image and its INT4 scale table, written from the data
// formats chapter (Weight image, INT4 weights, Scale table): BR block rows of stored
// tiles in increasing column order, encoded as pointers, headers, column indices and
// values (INT8 one byte per non-zero; INT4 two nibbles per byte, low nibble first, each
// tile byte-aligned, an odd count's last high nibble zero). The scale table holds one
// 8-byte record per (block row, group) at S + b*pitch + 8*g. Poisoned 64-bit sub-words
// are kept in a set the scratchpad model applies.
class ri_tb_wsd_img;
  int unsigned br;  // block rows
  int unsigned kc;  // tile columns
  bit          int4;
  int unsigned gsel;  // G = 32 << gsel
  stile_t      rows[][$];  // stored tiles per block row
  // layout (scratchpad byte addresses)
  int unsigned wt_base;
  int unsigned hdr_base;
  int unsigned col_base;
  int unsigned val_base;
  int unsigned tiles;
  int unsigned val_bytes;
  int unsigned scale_base;  // 256-byte aligned
  int unsigned scale_pitch;
  int unsigned ng;
  // encoded bytes and per-tile value offsets
  byte unsigned mem[int unsigned];  // scratchpad bytes written by the image
  bit          pois[int unsigned];  // poisoned sub-word indices (byte address / 8)
  int unsigned voff[][$];  // value offset of each stored tile
  int unsigned tidx[][$];  // tile index of each stored tile
  bit [15:0]   scale[][];  // scale[b*4 + r][g]
  int unsigned pad_row;  // VAL_BYTES fault: a pad byte after this row's values (-1: none)

  function new(int unsigned br_, int unsigned kc_, bit int4_, int unsigned gsel_);
    br        = br_;
    kc        = kc_;
    int4      = int4_;
    gsel      = gsel_;
    rows      = new[br];
    voff      = new[br];
    tidx      = new[br];
    pad_row   = 32'hFFFF_FFFF;
  endfunction

  function int unsigned g_size();
    return 32 << gsel;
  endfunction

  // Random value of the element type; INT4 values may be zero (a legal stored value).
  function int rand_val();
    if (int4) return int'($urandom_range(0, 15)) - 8;
    return int'($urandom_range(1, 255)) - 128;
  endfunction

  // Tiles: each (block row, column) is present with probability dens/100 when
  // allow(b, col) holds; pat_mode 0 random pattern, 1 dense, 2 one bit.
  function void gen(int unsigned dens, int unsigned pat_mode, bit allow[][]);
    for (int unsigned b = 0; b < br; b++) begin
      rows[b].delete();
      for (int unsigned c = 0; c < kc; c++) begin
        stile_t t;
        if (!allow[b][c] || $urandom_range(0, 99) >= dens) continue;
        t.col = c;
        case (pat_mode)
          1: t.pattern = 16'hFFFF;
          2: t.pattern = 16'h1 << $urandom_range(0, 15);
          default: begin
            t.pattern = 16'($urandom_range(1, 65535));
          end
        endcase
        for (int j = 0; j < 16; j++) t.vals[j] = (j < $countones(t.pattern)) ? rand_val() : 0;
        rows[b].push_back(t);
      end
    end
  endfunction

  function int unsigned tile_bytes(int unsigned cnt);
    return int4 ? (cnt + 1) / 2 : cnt;
  endfunction

  function void put8(int unsigned a, byte unsigned v);
    mem[a] = v;
  endfunction
  function void put16(int unsigned a, int unsigned v);
    put8(a, v[7:0]);
    put8(a + 1, v[15:8]);
  endfunction
  function void put32(int unsigned a, int unsigned v);
    put16(a, v[15:0]);
    put16(a + 2, v[31:16]);
  endfunction

  // Encodes the image at base and the scale table after it.
  function void encode(int unsigned base);
    int unsigned t;
    int unsigned v;
    int unsigned ptr_tile[];
    int unsigned ptr_voff[];
    mem.delete();
    tiles = 0;
    for (int unsigned b = 0; b < br; b++) tiles += rows[b].size();
    wt_base  = base;
    hdr_base = base + 8 * (br + 1);
    col_base = hdr_base + 4 * tiles;
    val_base = (col_base + 2 * tiles + 3) & ~32'd3;
    ptr_tile = new[br + 1];
    ptr_voff = new[br + 1];
    t = 0;
    v = 0;
    for (int unsigned b = 0; b < br; b++) begin
      ptr_tile[b] = t;
      ptr_voff[b] = v;
      voff[b].delete();
      tidx[b].delete();
      foreach (rows[b][i]) begin
        int unsigned cnt;
        cnt = $countones(rows[b][i].pattern);
        voff[b].push_back(v);
        tidx[b].push_back(t);
        put32(hdr_base + 4 * t, {16'(cnt), rows[b][i].pattern});
        put16(col_base + 2 * t, rows[b][i].col);
        for (int unsigned j = 0; j < tile_bytes(cnt); j++) begin
          byte unsigned by;
          if (int4) begin
            by[3:0] = 4'(rows[b][i].vals[2*j]);
            by[7:4] = (2 * j + 1 < cnt) ? 4'(rows[b][i].vals[2*j+1]) : 4'h0;
          end else begin
            by = 8'(rows[b][i].vals[j]);
          end
          put8(val_base + v + j, by);
        end
        v += tile_bytes(cnt);
        t++;
      end
      if (b == pad_row) begin
        put8(val_base + v, 8'h00);  // a byte no tile counts: VAL_BYTES of row b
        v++;
      end
    end
    ptr_tile[br] = t;
    ptr_voff[br] = v;
    val_bytes = v;
    for (int unsigned b = 0; b <= br; b++) begin
      put32(wt_base + 8 * b, ptr_tile[b]);
      put32(wt_base + 8 * b + 4, ptr_voff[b]);
    end
    // Scale table (INT4): pitch a multiple of 8, at least 8 * NG, sometimes larger.
    ng = (kc * 4 + g_size() - 1) / g_size();
    scale_pitch = 8 * ng + 8 * $urandom_range(0, 2);
    scale_base = ((val_base + val_bytes + 255) / 256 + $urandom_range(0, 2)) * 256;
    scale = new[4 * br];
    for (int unsigned m = 0; m < 4 * br; m++) begin
      scale[m] = new[ng];
      for (int unsigned g = 0; g < ng; g++) begin
        scale[m][g] = 16'($urandom());
        put16(scale_addr(m / 4, g) + 2 * (m % 4), scale[m][g]);
      end
    end
  endfunction

  function int unsigned scale_addr(int unsigned b, int unsigned g);
    return scale_base + b * scale_pitch + 8 * g;
  endfunction

  function int unsigned end_addr();
    return scale_base + br * scale_pitch;
  endfunction

  // Poisons each scale record with probability pct/100; returns how many.
  function int unsigned poison_scales(int unsigned pct);
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b < br; b++) begin
      for (int unsigned g = 0; g < ng; g++) begin
        if ($urandom_range(0, 99) < pct) begin
          pois[scale_addr(b, g) / 8] = 1'b1;
          n++;
        end
      end
    end
    return n;
  endfunction

  // Poisons value sub-words with probability pct/100.
  function void poison_values(int unsigned pct);
    // Only sub-words wholly inside the value array: a poisoned column index or header
    // would be a format error instead.
    for (int unsigned a = (val_base + 7) / 8; a < (val_base + val_bytes) / 8; a++) begin
      if ($urandom_range(0, 99) < pct) pois[a] = 1'b1;
    end
  endfunction

  // Poisons every other value sub-word wholly inside the value array, those whose index
  // has parity par; returns how many.
  function int unsigned poison_alt(int unsigned par);
    int unsigned n;
    n = 0;
    for (int unsigned a = (val_base + 7) / 8; a < (val_base + val_bytes) / 8; a++) begin
      if (a % 2 == par) begin
        pois[a] = 1'b1;
        n++;
      end
    end
    return n;
  endfunction

  function bit is_pois(int unsigned byte_addr);
    return pois.exists(byte_addr / 8);
  endfunction
endclass
