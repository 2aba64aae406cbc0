// ri_tb_wsd_jobs: the weight jobs of one compute command, as the loop nest of the dataflow
// chapter (Loop nest; INT4 weights) generates them: passes of E block rows (E/2 with INT4
// weights), pixel groups, K-slices of ks tile columns; each job with pg_first, pg_last,
// kc0, br_base, the entry range, buf_id (running slice count mod 2), bank (running
// pixel-group count mod 2) and, with INT4 weights, gend ((s+1)*ks*4 a multiple of G, or
// the last K-slice) and grp = s*ks*4/G. Optional entry ranges per K-slice (br_lo, br_hi)
// play the depthwise restriction; the image then has no tile outside them.
class ri_tb_wsd_jobs;
  wsd_job_t    q[$];
  int unsigned ks;
  int unsigned pass_e;
  int unsigned lo[];  // entry range per K-slice
  int unsigned hi[];
  int unsigned br;  // block rows of the image

  function new(int unsigned ks_, int unsigned pass_e_);
    ks     = ks_;
    pass_e = pass_e_;
  endfunction

  function int unsigned nslices(int unsigned kc);
    return (kc + ks - 1) / ks;
  endfunction

  // Entry ranges: the whole pass, or (ranged) a random sub-range per K-slice.
  function void set_ranges(int unsigned br_, int unsigned kc, bit ranged);
    br = br_;
    lo = new[nslices(kc)];
    hi = new[nslices(kc)];
    foreach (lo[s]) begin
      lo[s] = 0;
      hi[s] = pass_e - 1;
      if (ranged) begin
        lo[s] = $urandom_range(0, pass_e - 1);
        hi[s] = $urandom_range(lo[s], pass_e - 1);
      end
    end
  endfunction

  // Entry range of K-slice s in a pass of cnt entries (clamped to the pass, never empty).
  function int unsigned lo_of(int unsigned s, int unsigned cnt);
    return (lo[s] < cnt) ? lo[s] : cnt - 1;
  endfunction
  function int unsigned hi_of(int unsigned s, int unsigned cnt);
    return (hi[s] < cnt) ? hi[s] : cnt - 1;
  endfunction

  // Tiles allowed by the ranges (block row b, column c).
  function bit allowed(int unsigned b, int unsigned c);
    int unsigned e;
    int unsigned s;
    int unsigned cnt;
    e   = b % pass_e;
    s   = c / ks;
    cnt = (br - (b - e) < pass_e) ? br - (b - e) : pass_e;
    return e >= lo_of(s, cnt) && e <= hi_of(s, cnt);
  endfunction

  function void build(int unsigned br, int unsigned kc, int unsigned npg, bit int4,
                      int unsigned g, bit gend_en);
    int unsigned nsl;
    int unsigned slice_cnt;
    int unsigned pg_cnt;
    bit          first;
    q.delete();
    nsl       = nslices(kc);
    slice_cnt = 0;
    pg_cnt    = 0;
    first     = 1'b1;
    for (int unsigned p0 = 0; p0 < br; p0 += pass_e) begin
      int unsigned cnt;
      cnt = (br - p0 < pass_e) ? br - p0 : pass_e;
      for (int unsigned pg = 0; pg < npg; pg++) begin
        for (int unsigned s = 0; s < nsl; s++) begin
          wsd_job_t j;
          j           = '0;
          j.cmd_first = first;
          j.pg_first  = (s == 0);
          j.pg_last   = (s == nsl - 1);
          j.kc0       = 16'(s * ks);
          j.br_base   = 16'(p0);
          j.br_lo     = 8'(lo_of(s, cnt));
          j.br_hi     = 8'(hi_of(s, cnt));
          j.br_cnt    = 8'(cnt);
          j.buf_id    = slice_cnt[0];
          j.bank      = pg_cnt[0];
          if (int4) begin
            j.gend = gend_en && ((((s + 1) * ks * 4) % g == 0) || (s == nsl - 1));
            j.grp  = 16'(s * ks * 4 / g);
          end
          q.push_back(j);
          first = 1'b0;
          slice_cnt++;
        end
        pg_cnt++;
      end
    end
  endfunction
endclass
