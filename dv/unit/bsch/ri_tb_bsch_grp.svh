// ri_tb_bsch_grp: one expected slot group. grp is the side information the scheduler
// must issue; slot s < n carries the weight (INT8 in [7:0]), the poison of its value, the
// row tag (0..3) and the window column 4 * tcol + c of its element.
class ri_tb_bsch_grp;
  int unsigned     id;       // running group number of the stream
  grp_t            grp;
  int unsigned     n;        // valid slots, a prefix
  logic [15:0]     wt[S];
  bit              pois[S];
  logic [1:0]      row[S];
  logic [KW-1:0]   kcol[S];
  // BF16: valid slots are not a prefix (slot indices 16q + 4c, Sensor-hub slot 0); the
  // rows of the group's quads; dep: its quad sums share an accumulator (bank, entry, row)
  // with the group just before it in stream order (FP32 spacing)
  bit              bf;
  logic [S-1:0]    vm;
  logic [3:0]      rows;
  bit              dep;
  int unsigned     seg;      // segment number in the stream (BF16)
  bit              gdep;     // INT4: dep because the group before it is a gend group of its
                             // bank and entry
  bit              f8;       // FP8 group: valid slots on even indices, the weight in [7:0]

  function new(input int unsigned id_i);
    id = id_i;
    grp = '0;
    n = 0;
    for (int s = 0; s < S; s++) begin
      wt[s]   = '0;
      pois[s] = 1'b0;
      row[s]  = '0;
      kcol[s] = '0;
    end
    bf   = 1'b0;
    vm   = '0;
    rows = '0;
    dep  = 1'b0;
    seg  = 0;
    gdep = 1'b0;
    f8   = 1'b0;
  endfunction

  function string grp_str(input grp_t g);
    return $sformatf({"buf %0d bank %0d entry %0d job_last %0d pg_last %0d dtype %0d marker %0d",
                      " bpos %0d qlast %0d int4 %0d gend %0d sc_poison %0d scale %h",
                      " fp8 %0d act_e5m2 %0d wt_e5m2 %0d"}, g.buf_id,
                     g.bank, g.entry, g.job_last, g.pg_last, g.dtype, g.marker, g.bpos, g.qlast,
                     g.int4, g.gend, g.sc_poison, g.scale, g.fp8, g.act_e5m2, g.wt_e5m2);
  endfunction

  function string str();
    return $sformatf("group #%0d (%0d slots, %s)", id, n, grp_str(grp));
  endfunction

  // slot-valid mask the scheduler must show: the n lowest slots
  function logic [S-1:0] mask();
    logic [S-1:0] m;
    m = '0;
    if (bf) return vm;
    for (int s = 0; s < S; s++) if (s < n) m[s] = 1'b1;
    return m;
  endfunction
endclass
