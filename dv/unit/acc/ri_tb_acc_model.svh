// ri_tb_acc_model: reference model of the accumulator buffer, from the accumulator,
// numerics and dataflow chapters. Per lane p and row r a group contributes the INT32
// (wrapping) sum of the products of its valid slots tagged r and the OR of their poison
// bits; the sums add into the entry (block row x pixel group) of the group's bank. An
// entry whose valid bit is clear (bank allocated, never updated) reads as zero with no
// poison. The model keeps, per entry, the issue cycle and injection flips of its last
// write: an update issued RAM_DIST or more cycles after it reads the RAM word (so a flip
// is corrected or found uncorrectable), a closer one is forwarded and clean; a drain
// always reads the RAM. An uncorrectable word keeps its stored data bits, with poison.
class ri_tb_acc_model;
  ri_tb_acc_hsiao  hs;
  ent_data_t       data[2][E];
  ent_pois_t       pois[2][E];
  bit              valid[2][E];
  longint          wr_cyc[2][E];
  logic [CW-1:0]   wr_flip[2][E];
  // statistics: issue distance to the previous update of the entry (index RAM_DIST: that
  // distance or more), first updates, RAM words decoded with an injected flip
  int unsigned     n_dist[RAM_DIST+1];
  int unsigned     n_first;
  int unsigned     n_upd;
  // INT4 layers (numerics chapter, INT4 weights): per logical entry e < E/2 and row the
  // group partial (data, poison, present) and the running sum (data, poison, ever
  // written); the issue cycle and injection flips of the last sum write of row 0.
  bit              b_int4[2];
  ent_data_t       p4d[2][E/2];
  ent_pois_t       p4p[2][E/2];
  logic [3:0]      p4v[2][E/2];
  ent_data_t       a4d[2][E/2];
  ent_pois_t       a4p[2][E/2];
  logic [3:0]      a4v[2][E/2];
  longint          a4_cyc[2][E/2];
  logic [CW-1:0]   a4_flip[2][E/2];
  int unsigned     n_fold;          // folds of a present row (per row)
  int unsigned     n_fold_none;     // gend groups with no present row
  int unsigned     n_fold_abs;      // rows not present at a fold
  int unsigned     n_t_nan, n_t_inf, n_t_zero, n_t_pois, n_sum_ram;

  function new();
    hs = new();
    reset_all();
    foreach (n_dist[i]) n_dist[i] = 0;
    n_first = 0;
    n_upd   = 0;
  endfunction

  // bank allocation (release, flush, reset): every valid bit clears
  function void allocate(input int unsigned b);
    for (int unsigned e = 0; e < E; e++) begin
      valid[b][e]   = 1'b0;
      wr_flip[b][e] = '0;
      wr_cyc[b][e]  = 0;
      data[b][e]    = '0;
      pois[b][e]    = '0;
    end
    b_int4[b] = 1'b0;
    for (int unsigned e = 0; e < E / 2; e++) begin
      p4d[b][e]     = '0;
      p4p[b][e]     = '0;
      p4v[b][e]     = '0;
      a4d[b][e]     = '0;
      a4p[b][e]     = '0;
      a4v[b][e]     = '0;
      a4_cyc[b][e]  = 0;
      a4_flip[b][e] = '0;
    end
  endfunction

  function void reset_all();
    allocate(0);
    allocate(1);
  endfunction

  // segmented reduction of one group, written from its definition
  function void reduce(input logic [S-1:0][L-1:0][31:0] prod,
                       input logic [S-1:0][L-1:0]       ppois,
                       input logic [S-1:0]              sv,
                       input logic [S-1:0][1:0]         row,
                       output ent_data_t                sum,
                       output ent_pois_t                psum);
    sum  = '0;
    psum = '0;
    for (int unsigned s = 0; s < S; s++) begin
      if (sv[s]) begin
        for (int unsigned p = 0; p < L; p++) begin
          sum[row[s]][p]  = sum[row[s]][p] + prod[s][p];
          psum[row[s]][p] = psum[row[s]][p] | ppois[s][p];
        end
      end
    end
  endfunction

  // the decoder's view of word 0 (row 0, lane 0) stored with the flips 'f'
  function rd_res_t decode0(input logic [CW-1:0] f, inout ent_data_t d, inout ent_pois_t p);
    rd_res_t r;
    r.kind     = RD_CLEAN;
    r.syndrome = '0;
    case ($countones(f))
      0: ;
      1: begin
        r.kind     = RD_CE;
        r.syndrome = hs.syndrome(f);
      end
      2: begin
        r.kind     = RD_UE;
        r.syndrome = hs.syndrome(f);
        d[0][0]    = d[0][0] ^ f[ACC_DW-1:0];
        p[0][0]    = 1'b1;
      end
      default: $fatal(1, "model: injection of more than two flips is not predicted");
    endcase
    return r;
  endfunction

  // an update that will fail its old-value read (used to keep both paths from failing
  // in one cycle)
  function bit update_ue(input int unsigned b, input int unsigned e, input longint t);
    return valid[b][e] && (t - wr_cyc[b][e] >= RAM_DIST) && ($countones(wr_flip[b][e]) == 2);
  endfunction

  function bit drain_ue(input int unsigned b, input int unsigned e);
    return valid[b][e] && ($countones(wr_flip[b][e]) == 2);
  endfunction

  // one update issued in cycle t; 'flip' is the injection applied to its write
  function rd_res_t update(input int unsigned b, input int unsigned e,
                           input ent_data_t sum, input ent_pois_t psum, input longint t,
                           input logic [CW-1:0] flip);
    ent_data_t   old;
    ent_pois_t   op;
    rd_res_t     r;
    longint      d;
    r.kind     = RD_CLEAN;
    r.syndrome = '0;
    n_upd++;
    if (valid[b][e]) begin
      old = data[b][e];
      op  = pois[b][e];
      d   = t - wr_cyc[b][e];
      n_dist[(d >= RAM_DIST) ? RAM_DIST : d]++;
      if (d >= RAM_DIST) r = decode0(wr_flip[b][e], old, op);
    end else begin
      old = '0;
      op  = '0;
      n_first++;
    end
    for (int unsigned rr = 0; rr < ACC_ROWS; rr++) begin
      for (int unsigned p = 0; p < L; p++) begin
        data[b][e][rr][p] = old[rr][p] + sum[rr][p];
        pois[b][e][rr][p] = op[rr][p] | psum[rr][p];
      end
    end
    valid[b][e]   = 1'b1;
    wr_cyc[b][e]  = t;
    wr_flip[b][e] = flip;
    return r;
  endfunction

  // one BF16 group (numerics chapter, BF16 products and sums): each row of 'mask' adds its
  // quad sum to the row's value in stream order with one binary32 fadd of the C reference,
  // starting from +0.0 (the all-zero word of an allocated entry); poison ORs in. Other rows
  // are unchanged. BF16 tests inject nothing, so the words stay clean.
  function void update_fp(input int unsigned b, input int unsigned e, input logic [3:0] mask,
                          input ent_data_t qsum, input ent_pois_t qpois);
    n_upd++;
    if (!valid[b][e]) n_first++;
    for (int unsigned rr = 0; rr < ACC_ROWS; rr++) begin
      if (mask[rr]) begin
        for (int unsigned p = 0; p < L; p++) begin
          data[b][e][rr][p] = ri_ref_fadd(data[b][e][rr][p], qsum[rr][p]);
          pois[b][e][rr][p] = pois[b][e][rr][p] | qpois[rr][p];
        end
      end
    end
    valid[b][e]   = 1'b1;
    wr_flip[b][e] = '0;
  endfunction

  // one INT4 group issued in cycle t (fp: W4A16, binary32 partials): the rows of 'mask'
  // add their row or quad sums into the partials; a gend group then folds every present
  // row: t = smul(P, s) with the C reference, A = fadd(A, t) from +0.0, poison of t the
  // partial's OR the scale record's; the partials become empty. 'flip' is the injection
  // applied to the sum write of row 0, lane 0 (a fold of a present row 0). The sum of
  // row 0 is read from the RAM (decoded with its flips) when the fold is at least
  // SUM_RAM_DIST cycles after that row's last sum write, else forwarded clean.
  function rd_res_t update4(input int unsigned b, input int unsigned e, input bit fp,
                            input logic [3:0] mask, input ent_data_t sum,
                            input ent_pois_t psum, input bit gend,
                            input logic [3:0][15:0] scale, input bit scp, input longint t,
                            input logic [CW-1:0] flip);
    rd_res_t     r;
    ent_data_t   od;
    ent_pois_t   op;
    logic [31:0] tv;
    bit          tp;
    r.kind     = RD_CLEAN;
    r.syndrome = '0;
    b_int4[b]  = 1'b1;
    n_upd++;
    for (int unsigned rr = 0; rr < ACC_ROWS; rr++) begin
      if (mask[rr]) begin
        for (int unsigned p = 0; p < L; p++) begin
          if (fp) p4d[b][e][rr][p] = ri_ref_fadd(p4v[b][e][rr] ? p4d[b][e][rr][p] : 32'h0,
                                                 sum[rr][p]);
          else p4d[b][e][rr][p] = (p4v[b][e][rr] ? p4d[b][e][rr][p] : 32'h0) + sum[rr][p];
          p4p[b][e][rr][p] = (p4v[b][e][rr] && p4p[b][e][rr][p]) | psum[rr][p];
        end
        p4v[b][e][rr] = 1'b1;
      end
    end
    if (!gend) return r;
    if (p4v[b][e] == '0) n_fold_none++;
    od = a4d[b][e];
    op = a4p[b][e];
    if (p4v[b][e][0] && a4v[b][e][0] && (t - a4_cyc[b][e] >= SUM_RAM_DIST)) begin
      r = decode0(a4_flip[b][e], od, op);
      n_sum_ram++;
    end
    for (int unsigned rr = 0; rr < ACC_ROWS; rr++) begin
      if (p4v[b][e][rr]) begin
        n_fold++;
        for (int unsigned p = 0; p < L; p++) begin
          tv = fp ? ri_ref_smul_f(p4d[b][e][rr][p], scale[rr])
                  : ri_ref_smul_i(p4d[b][e][rr][p], scale[rr]);
          tp = p4p[b][e][rr][p] | scp;
          if (tv[30:23] == 8'hFF && tv[22:0] != 0) n_t_nan++;
          else if (tv[30:0] == {8'hFF, 23'h0}) n_t_inf++;
          else if (tv[30:0] == 0) n_t_zero++;
          if (tp) n_t_pois++;
          a4d[b][e][rr][p] = ri_ref_fadd(a4v[b][e][rr] ? od[rr][p] : 32'h0, tv);
          a4p[b][e][rr][p] = (a4v[b][e][rr] && op[rr][p]) | tp;
        end
        a4v[b][e][rr] = 1'b1;
      end else begin
        n_fold_abs++;
      end
    end
    if (p4v[b][e][0]) begin
      a4_cyc[b][e]  = t;
      a4_flip[b][e] = flip;
    end
    p4v[b][e] = '0;
    p4d[b][e] = '0;
    p4p[b][e] = '0;
    return r;
  endfunction

  function rd_res_t drain(input int unsigned b, input int unsigned e,
                          output ent_data_t d, output ent_pois_t p);
    rd_res_t r;
    r.kind     = RD_CLEAN;
    r.syndrome = '0;
    if (b_int4[b]) begin
      // an INT4 bank drains the sums; a row never folded is +0.0
      for (int unsigned rr = 0; rr < ACC_ROWS; rr++) begin
        for (int unsigned q = 0; q < L; q++) begin
          d[rr][q] = a4v[b][e][rr] ? a4d[b][e][rr][q] : 32'h0;
          p[rr][q] = a4v[b][e][rr] ? a4p[b][e][rr][q] : 1'b0;
        end
      end
      if (a4v[b][e][0]) r = decode0(a4_flip[b][e], d, p);
      return r;
    end
    if (!valid[b][e]) begin
      d = '0;
      p = '0;
    end else begin
      d = data[b][e];
      p = pois[b][e];
      r = decode0(wr_flip[b][e], d, p);
    end
    return r;
  endfunction
endclass
