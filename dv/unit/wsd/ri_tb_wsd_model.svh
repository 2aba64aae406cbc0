// ri_tb_wsd_model: expected output of the weight stream decoder for an image and its jobs,
// from the weight stream decoder chapter (Tile fields), the interfaces chapter (tile_t,
// wsc_t) and the dataflow chapter (Weight groups): per job and entry e of its range the
// stored tiles of block row br_base + e with kc0 <= column < kc0 + ks, in column order;
// seg_last on a segment's last tile, gend with it in a gend job; a null tile (count 0,
// seg_last) for an entry without a tile when the job is gend or e is br_hi; job_last and
// the job's pg_last on the last tile of entry br_hi; buf_id and bank on every tile;
// values in bitmap order (INT8 in [7:0], INT4 in [3:0], zero beyond count); poison per
// value (pq, bit j with value j, zero beyond count): value j is poisoned when its byte
// (INT8 byte j, INT4 byte j/2) lies in a poisoned sub-word, whatever the tile's other
// bytes (compute dataflow chapter, Poison). The tiles in tq carry zero poison; the
// checker compares the delivered poison with pq. One scale record per tile with seg_last and
// gend: the scales of channels 4b .. 4b+3 for group grp, poisoned with its sub-word.
class ri_tb_wsd_model;
  tile_t       tq[$];  // expected tiles in order (poison zero)
  logic [15:0] pq[$];  // expected per-value poison of each tile of tq
  int unsigned n_mix;  // tiles of tq with clean and poisoned values
  wsc_t  rq[$];  // expected scale records in order

  function void build(ri_tb_wsd_img img, ri_tb_wsd_jobs jobs);
    tq.delete();
    pq.delete();
    rq.delete();
    n_mix = 0;
    foreach (jobs.q[i]) begin
      wsd_job_t j;
      j = jobs.q[i];
      for (int unsigned e = j.br_lo; e <= j.br_hi; e++) begin
        int unsigned b;
        int unsigned n;
        bit          last_e;
        b      = j.br_base + e;
        last_e = (e == j.br_hi);
        n      = 0;
        foreach (img.rows[b][k]) begin
          if (img.rows[b][k].col >= j.kc0 && img.rows[b][k].col < j.kc0 + jobs.ks) n++;
        end
        if (n == 0) begin
          if (j.gend || last_e) begin
            tile_t t;
            t          = '0;
            t.entry    = 8'(e);
            t.seg_last = 1'b1;
            t.gend     = j.gend;
            t.job_last = last_e;
            t.pg_last  = last_e && j.pg_last;
            t.buf_id   = j.buf_id;
            t.bank     = j.bank;
            tq.push_back(t);
            pq.push_back('0);
            if (j.gend) rq.push_back(rec(img, b, e, j.grp));
          end
          continue;
        end
        begin
          int unsigned m;
          m = 0;
          foreach (img.rows[b][k]) begin
            stile_t s;
            tile_t  t;
            logic [15:0] pv;
            int unsigned cnt;
            s = img.rows[b][k];
            if (!(s.col >= j.kc0 && s.col < j.kc0 + jobs.ks)) continue;
            m++;
            cnt        = $countones(s.pattern);
            t          = '0;
            t.pattern  = s.pattern;
            t.count    = 5'(cnt);
            t.tcol     = 4'(s.col - j.kc0);
            t.entry    = 8'(e);
            t.seg_last = (m == n);
            t.gend     = (m == n) && j.gend;
            t.job_last = (m == n) && last_e;
            t.pg_last  = (m == n) && last_e && j.pg_last;
            t.buf_id   = j.buf_id;
            t.bank     = j.bank;
            for (int v = 0; v < 16; v++) begin
              if (v < cnt) t.vals[v] = img.int4 ? {12'h0, 4'(s.vals[v])} : {8'h0, 8'(s.vals[v])};
            end
            pv = '0;
            for (int unsigned v = 0; v < cnt; v++) begin
              if (img.is_pois(img.val_base + img.voff[b][k] + (img.int4 ? v / 2 : v))) pv[v] = 1'b1;
            end
            if (pv != '0 && pv != 16'((17'h1 << cnt) - 1)) n_mix++;
            tq.push_back(t);
            pq.push_back(pv);
            if (t.gend) rq.push_back(rec(img, b, e, j.grp));
          end
        end
      end
    end
  endfunction

  function wsc_t rec(ri_tb_wsd_img img, int unsigned b, int unsigned e, int unsigned g);
    wsc_t r;
    r        = '0;
    r.entry  = 8'(e);
    r.poison = img.is_pois(img.scale_addr(b, g));
    for (int r4 = 0; r4 < 4; r4++) r.scale[r4] = img.scale[4*b+r4][g];
    return r;
  endfunction

  // Position in tq of the last tile of block row b (the VAL_BYTES failure), or -1.
  function int find_last_of_row(ri_tb_wsd_img img, ri_tb_wsd_jobs jobs, int unsigned b);
    int idx;
    int pos;
    idx = 0;
    pos = -1;
    // Walk the stream again, counting tiles, and note the position of the row's last tile.
    foreach (jobs.q[i]) begin
      wsd_job_t j;
      j = jobs.q[i];
      for (int unsigned e = j.br_lo; e <= j.br_hi; e++) begin
        int unsigned bb;
        int unsigned n;
        bb = j.br_base + e;
        n  = 0;
        foreach (img.rows[bb][k]) begin
          if (img.rows[bb][k].col >= j.kc0 && img.rows[bb][k].col < j.kc0 + jobs.ks) begin
            if (bb == b && k == img.rows[b].size() - 1 && pos < 0) pos = idx;
            idx++;
            n++;
          end
        end
        if (n == 0 && (j.gend || e == j.br_hi)) idx++;
      end
    end
    return pos;
  endfunction
endclass
