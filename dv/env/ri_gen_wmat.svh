// ri_gen_wmat: random INT8 weight matrices with a chosen sparsity pattern, for the BBCSR
// image encoder. Padding channels (ci >= in_c of each tap) are always zero, and depthwise
// matrices are block diagonal (output channel m only at k = tap*Cp + m).
class ri_gen_wmat;
  typedef enum int {
    SP_DENSE,       // every element random (stored dense, pattern 0xFFFF)
    SP_RAND50,      // each element zero with probability 1/2
    SP_BLOCK,       // whole 4x4 tiles present or absent, present tiles 2x2-block patterns
    SP_EMPTY_ROWS,  // some block rows have no tile at all
    SP_RUNS,        // runs of absent tiles along K
    SP_SINGLE,      // one non-zero per present tile
    SP_NUM
  } sparsity_e;

  static function string name(sparsity_e s);
    case (s)
      SP_DENSE:      return "dense";
      SP_RAND50:     return "rand50";
      SP_BLOCK:      return "block";
      SP_EMPTY_ROWS: return "empty_rows";
      SP_RUNS:       return "runs";
      SP_SINGLE:     return "single";
      default:       return "?";
    endcase
  endfunction

  static function sparsity_e from_name(string s);
    for (int i = 0; i < SP_NUM; i++) if (name(sparsity_e'(i)) == s) return sparsity_e'(i);
    ri_log::error({"unknown sparsity pattern ", s});
    return SP_DENSE;
  endfunction

  static function byte nzval();
    byte v;
    do v = byte'($urandom); while (v == 0);
    return v;
  endfunction

  // m x (taps*cp) matrix; in_c real channels per tap.
  static function ri_wmat gen(int m, int taps, int cp, int in_c, bit depthwise,
                              sparsity_e sp);
    ri_wmat w = new(m, taps * cp);
    int kc = (taps * cp) / 4;
    int br = (m + 3) / 4;
    bit tile_on[];
    int run_left = 0;
    bit run_on = 1;
    tile_on = new[br * kc];
    // tile presence
    for (int b = 0; b < br; b++) begin
      bit row_empty = (sp == SP_EMPTY_ROWS) && ($urandom_range(2) == 0);
      for (int c = 0; c < kc; c++) begin
        bit on = 1;
        case (sp)
          SP_BLOCK: on = $urandom_range(1);
          SP_EMPTY_ROWS: on = !row_empty;
          SP_RUNS: begin
            if (run_left == 0) begin
              run_on = !run_on;
              run_left = $urandom_range(6, 1);
            end
            run_left--;
            on = run_on;
          end
          default: on = 1;
        endcase
        tile_on[b * kc + c] = on;
      end
    end
    for (int r = 0; r < m; r++) begin
      for (int k = 0; k < taps * cp; k++) begin
        int tap = k / cp;
        int ci = k % cp;
        int b = r / 4;
        int c = k / 4;
        byte v = 0;
        if (ci >= in_c) continue;
        if (depthwise && ci != r) continue;
        if (!tile_on[b * kc + c]) continue;
        case (sp)
          SP_DENSE:  v = byte'($urandom);
          SP_RAND50: v = ($urandom_range(1) == 0) ? 8'sd0 : nzval();
          SP_BLOCK: begin
            // 2x2 sub-blocks of the tile on or off by a hash of their position
            int sb = ((r % 4) / 2) * 2 + (k % 4) / 2;
            int h = (b * 131 + c * 71 + sb * 29) % 3;
            v = (h == 0) ? 8'sd0 : nzval();
          end
          SP_SINGLE: v = ((r % 4) == (c % 4) && (k % 4) == ((b + c) % 4)) ? nzval() : 8'sd0;
          default:   v = ($urandom_range(3) == 0) ? 8'sd0 : nzval();
        endcase
        if (depthwise && sp != SP_DENSE && v == 0 && $urandom_range(1)) v = nzval();
        w.set(r, k, v);
      end
    end
    return w;
  endfunction
endclass
