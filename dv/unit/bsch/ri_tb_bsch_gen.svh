// ri_tb_bsch_gen: the tile stream of the weight stream decoder, as the weight stream
// decoder chapter (Tile fields) and the dataflow chapter (loop nest) define it. One call
// of next_job() appends one weight job's tiles to out: for each pass entry br_lo..br_hi
// the tiles of that block row in the K-slice (columns strictly increasing, 0 .. KS-1),
// seg_last on each segment's last tile, job_last and pg_last on the job's last tile, and
// a null tile (count 0, pattern 0, entry br_hi, seg_last) when the last segment is empty.
// A segment with no tile produces nothing. buf_id toggles with every job and bank with
// every pixel group (a random number of K-slices). Values are random non-zero INT8 bytes
// in bits [7:0] with zero upper bits, zero beyond count. Poison is per value (poison[j]
// with vals[j], zero beyond count): poison_pct of the tiles have poisoned values, as the
// decoder delivers them from poisoned 64-bit sub-words: all of them, or the values up to
// or from a random cut (a sub-word boundary inside the tile), or (mixed_pct of those) a
// run of values and random others. In source mode the patterns come from src (the exhaustive
// sweep) instead of the pattern class.
// INT4 (int4, dataflow chapter, Weight groups (INT4)): values are random nibbles in bits
// [3:0] with random upper bits (not part of the value); gend_pct of the jobs are gend
// jobs: every segment's last tile carries seg_last and gend, and every block row of the
// range without a tile gets a null tile (count 0, seg_last, gend), so the job's last
// segment is never empty. Each seg_last && gend tile has a scale record (rec_out, in tile
// order: entry, random scales, poison with rec_poison_pct).
class ri_tb_bsch_gen;
  // knobs
  pat_mode_e     pat_mode;
  int unsigned   empty_pct;      // percent of segments with no tile
  int unsigned   null_job_pct;   // percent of jobs with no tile at all (null tile only)
  bit            full_seg;       // every column of the K-slice present
  int unsigned   min_tiles;      // tiles of a non-empty segment: min_tiles .. KS
  int unsigned   max_entries;    // pass entries per job, 1 .. max_entries
  int unsigned   slices_max;     // K-slices per pixel group, 1 .. slices_max
  int unsigned   poison_pct;     // percent of tiles with poisoned values
  int unsigned   mixed_pct;      // of those, percent with random runs of poisoned values
  int unsigned   n_pois_tiles;   // tiles generated with a poisoned value
  int unsigned   n_mix_tiles;    // of those, with a clean value too
  bit            use_src;        // take patterns from src
  logic [15:0]   src[$];
  bit            null_pending;   // source mode: the next job is a null-only job
  int unsigned   ks;             // tile columns per K-slice: KS (INT8) or KSB (BF16)
  bit            bf16;           // BF16 values: random non-zero 16-bit words
  int unsigned   row_pct;        // percent of tiles with one non-empty row (BF16 quads)
  int unsigned   nrows;          // rows used by such tiles: 0 .. nrows-1
  bit            int4;           // INT4 weights: nibble values, gend jobs, scale records
  int unsigned   gend_pct;       // percent of gend jobs (INT4)
  int unsigned   rec_poison_pct; // percent of poisoned scale records
  bit            one_tile;       // non-empty segments have exactly one tile
  int            fixed_lo;       // >= 0 (INT4): every job streams entries fixed_lo ..
  int unsigned   fixed_n;        //   fixed_lo + fixed_n - 1
  wsc_t          rec_out[$];     // scale records of the gend tiles in out, in order
  int unsigned   n_rec;
  int unsigned   n_gend_jobs;
  int unsigned   n_gend_null;    // null tiles with gend
  // state
  bit            buf_id;
  bit            bank;
  int unsigned   slice_in_pg;
  int unsigned   slices_this_pg;
  tile_t         out[$];
  int unsigned   n_jobs;
  int unsigned   n_tiles;
  int unsigned   n_null;
  int unsigned   n_empty_seg;

  function new();
    pat_mode       = PM_RANDOM;
    empty_pct      = 10;
    null_job_pct   = 5;
    full_seg       = 1'b0;
    min_tiles      = 1;
    max_entries    = 6;
    slices_max     = 3;
    poison_pct     = 15;
    mixed_pct      = 0;
    n_pois_tiles   = 0;
    n_mix_tiles    = 0;
    use_src        = 1'b0;
    null_pending   = 1'b0;
    ks             = KS;
    bf16           = 1'b0;
    row_pct        = 0;
    nrows          = 4;
    int4           = 1'b0;
    gend_pct       = 50;
    rec_poison_pct = 15;
    one_tile       = 1'b0;
    fixed_lo       = -1;
    fixed_n        = 1;
    n_rec          = 0;
    n_gend_jobs    = 0;
    n_gend_null    = 0;
    buf_id         = 1'($urandom());
    bank           = 1'($urandom());
    slice_in_pg    = 0;
    slices_this_pg = 1;
    n_jobs         = 0;
    n_tiles        = 0;
    n_null         = 0;
    n_empty_seg    = 0;
  endfunction

  function logic [15:0] bits_pattern(input int unsigned nbits);
    logic [15:0] p;
    int unsigned b;
    p = '0;
    while ($countones(p) < nbits) begin
      b = $urandom_range(0, 15);
      p[b] = 1'b1;
    end
    return p;
  endfunction

  function logic [15:0] pattern();
    pat_mode_e m;
    logic [15:0] p;
    if (row_pct != 0 && $urandom_range(0, 99) < row_pct) begin
      p = '0;
      do p[(3 - $urandom_range(0, nrows - 1)) * 4 +: 4] = 4'($urandom()); while (p == 0);
      return p;
    end
    m = pat_mode;
    if (m == PM_MIXED) m = pat_mode_e'($urandom_range(0, 4));
    case (m)
      PM_DENSE:  p = 16'hFFFF;
      PM_SINGLE: p = bits_pattern(1);
      PM_LOW:    p = bits_pattern($urandom_range(1, 3));
      PM_HIGH:   p = bits_pattern($urandom_range(13, 16));
      default: begin
        do p = 16'($urandom()); while (p == 16'h0000);
      end
    endcase
    return p;
  endfunction

  // Per-value poison of a tile of n values (bit j: value j), see the class header.
  function logic [15:0] vpois(input int unsigned n);
    logic [15:0] all;
    logic [15:0] p;
    int unsigned a;
    int unsigned b;
    int unsigned k;
    if (n == 0 || $urandom_range(0, 99) >= poison_pct) return '0;
    all = 16'((17'h1 << n) - 1);
    a = $urandom_range(0, n - 1);
    b = $urandom_range(a, n - 1);
    k = (mixed_pct != 0 && $urandom_range(0, 99) < mixed_pct) ? 3 : $urandom_range(0, 2);
    case (k)
      0: p = all;
      1: p = all & ~16'((17'h1 << a) - 1);  // values a .. n-1
      2: p = 16'((17'h1 << (b + 1)) - 1);   // values 0 .. b
      default: p = (16'((17'h1 << (b + 1)) - 1) & ~16'((17'h1 << a) - 1)) | 16'($urandom());
    endcase
    p = p & all;
    n_pois_tiles++;
    if (p != all) n_mix_tiles++;
    return p;
  endfunction

  function tile_t make_tile(input logic [15:0] pat, input int unsigned col,
                            input int unsigned entry);
    tile_t t;
    int unsigned n;
    t = '0;
    t.pattern = pat;
    n = $countones(pat);
    t.count = 5'(n);
    t.tcol = 4'(col);
    t.entry = 8'(entry);
    t.buf_id = buf_id;
    t.bank = bank;
    t.poison = vpois(n);
    for (int unsigned j = 0; j < 16; j++)
      if (int4) t.vals[j] = (j < n) ? 16'($urandom()) : 16'h0000;
      else t.vals[j] = (j < n) ? (bf16 ? 16'($urandom_range(1, 65535))
                                       : {8'h00, 8'($urandom_range(1, 255))}) : 16'h0000;
    return t;
  endfunction

  function bit src_empty();
    return use_src && src.size() == 0 && !null_pending;
  endfunction

  // append one job to out; returns 0 when the source is exhausted (nothing appended)
  function bit next_job();
    int unsigned nent;
    int unsigned lo;
    int unsigned hi;
    int unsigned ntiles;
    int unsigned need;
    bit          all_empty;
    bit          last_empty;
    bit          pg_last;
    bit          gend;
    tile_t       jt[$];
    tile_t       t;
    if (src_empty()) return 1'b0;
    if (slice_in_pg == 0) slices_this_pg = $urandom_range(1, slices_max);
    pg_last = (slice_in_pg == slices_this_pg - 1);
    nent = $urandom_range(1, max_entries);
    lo = $urandom_range(0, NE - nent);
    gend = 1'b0;
    if (int4) begin
      gend = ($urandom_range(0, 99) < gend_pct);
      if (fixed_lo >= 0) begin
        nent = fixed_n;
        lo = fixed_lo;
      end
    end
    hi = lo + nent - 1;
    all_empty = use_src ? null_pending : ($urandom_range(0, 99) < null_job_pct);
    if (use_src && null_pending) null_pending = 1'b0;
    last_empty = 1'b1;
    for (int unsigned e = lo; e <= hi; e++) begin
      if (all_empty || $urandom_range(0, 99) < empty_pct) ntiles = 0;
      else if (full_seg) ntiles = ks;
      else if (one_tile) ntiles = 1;
      else ntiles = $urandom_range(min_tiles, ks);
      if (use_src && ntiles > src.size()) ntiles = src.size();
      if (ntiles == 0) n_empty_seg++;
      // columns: a uniformly random ntiles-subset of 0 .. KS-1, in increasing order
      need = ntiles;
      for (int unsigned c = 0; c < ks; c++) begin
        if (need != 0 && $urandom_range(0, ks - c - 1) < need) begin
          t = make_tile(use_src ? src.pop_front() : pattern(), c, e);
          need--;
          t.seg_last = (need == 0);
          t.gend = gend && t.seg_last;
          jt.push_back(t);
        end
      end
      if (gend && ntiles == 0) begin
        // a block row of a gend job without a tile closes its group with a null tile
        t = make_tile(16'h0000, $urandom_range(0, ks - 1), e);
        t.seg_last = 1'b1;
        t.gend = 1'b1;
        jt.push_back(t);
        n_gend_null++;
      end
      last_empty = (ntiles == 0) && !gend;
      if (use_src && src.size() == 0) begin
        hi = e;
        break;
      end
    end
    if (last_empty) begin
      // the job's last segment is empty: its markers ride on a null tile
      t = make_tile(16'h0000, $urandom_range(0, ks - 1), hi);
      t.seg_last = 1'b1;
      jt.push_back(t);
      n_null++;
    end
    jt[jt.size()-1].job_last = 1'b1;
    jt[jt.size()-1].pg_last  = pg_last;
    foreach (jt[i]) begin
      out.push_back(jt[i]);
      if (jt[i].seg_last && jt[i].gend) begin
        wsc_t r;
        r.poison = ($urandom_range(0, 99) < rec_poison_pct);
        r.entry  = jt[i].entry;
        r.scale  = {$urandom(), $urandom()};
        rec_out.push_back(r);
        n_rec++;
      end
    end
    if (gend) n_gend_jobs++;
    n_tiles += jt.size();
    n_jobs++;
    buf_id = ~buf_id;
    slice_in_pg++;
    if (pg_last) begin
      slice_in_pg = 0;
      bank = ~bank;
    end
    return 1'b1;
  endfunction
endclass
