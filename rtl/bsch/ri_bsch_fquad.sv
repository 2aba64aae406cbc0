// ri_bsch_fquad: FP8 quad packer of the bitmap scheduler (Vision-inference, 16 FP8 slots as
// four quads). A quad is one non-empty tile row, in stream order; a group takes the next
// quad of a segment and each following quad of that segment while its row differs from
// every row already taken, up to four quads. Two decision streams run on the tile queue:
// the front (the oldest segment, the queue head, four tiles) and the back (the segments
// after it in the same job, two tiles from a second read port). Each cycle one group is
// decided; the back is chosen when the front's group would share an accumulator with the
// group decided just before (FP32 spacing) and the back's would not, or when the front
// waits for tiles, so dense segments issue interleaved, one group per cycle. Each
// segment's groups keep their order; a back stream never closes a job_last segment and
// never takes a tile with a parity error, so the job's end markers ride on its last group
// and every error is found by the front as for the other packers. Back tiles stay in the
// queue until the front closes its segment, which pops them with its own. Stage B places
// position c of quad q on slot index 8q + 2c (value byte, its poison, row, tile column,
// c); the other indices are zero. o_grp_dep marks a group sharing an accumulator (bank,
// entry, row) with the group decided before it. Handshakes: o_npop tiles per cycle from
// the head; groups by i_grp_room (room for two; low unless i_en, the layer is FP8). Latency:
// head tile to group two cycles; a back stream starts one cycle after its boundary is seen.
module ri_bsch_fquad
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned H = CFG.WSD_TPC + 2,  // tiles shown at the head
    parameter int unsigned TD = 16,  // tile queue depth
    parameter int unsigned KB = 2,  // back tiles shown after the back window's first entry
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned TDW = $clog2(TD)
) (
    input  logic             i_clk,             // clock
    input  logic             i_rst_n,           // synchronous reset, active low
    input  logic             i_flush,           // drop the decided group and both streams
    input  logic             i_en,              // the layer is FP8: the packer runs
    input  logic             i_act_e5m2,        // layer activation format
    input  logic             i_wt_e5m2,         // layer weight format
    // front: oldest tiles of the tile queue
    /* verilator lint_off UNUSEDSIGNAL */  // tiles beyond the four a group can use
    input  ptile_t [  H-1:0] i_head,            // oldest tiles, stream order
    input  logic   [  H-1:0] i_head_valid,      // held tiles, a prefix
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [  TDW:0] i_tcnt,            // tiles held
    // first seg_last tile held (the front segment's last tile)
    input  logic             i_sl_valid,        // one is held
    input  logic   [TDW-1:0] i_sl_ptr,          // its queue entry
    input  logic   [  TDW:0] i_sl_off,          // its distance from the head
    input  logic             i_sl_jl,           // it is the job's last tile
    // back window: entries o_bptr .. o_bptr + KB
    output logic   [TDW-1:0] o_bptr,            // first entry of the back window
    input  ptile_t [   KB:0] i_bhead,           // the entries as stored
    input  logic   [   KB:0] i_bhead_ok,        // both parity checks pass
    output logic   [  TDW:0] o_npop,            // tiles taken from the head this cycle
    // groups
    input  logic             i_grp_room,        // consumer can take two groups
    output logic             o_grp_valid,       // a group is complete
    output grp_t             o_grp,             // group information
    output logic             o_grp_dep,         // shares an accumulator with the last
    output logic   [  S-1:0] o_grp_slot_valid,  // present positions
    output slot_t  [  S-1:0] o_grp_slot,        // slots
    // status
    output logic             o_idle             // no tile partly taken, no back stream
);

  localparam int unsigned NT = TILE_DIM;  // tiles a group can span (one quad each at least)
  localparam int unsigned NQ = TILE_DIM;  // quads per group
  localparam int unsigned QS = S / NQ;  // INT8 slot indices per quad (8)
  localparam int unsigned BS = QS / TILE_DIM;  // slot index step of a column (2)
  localparam int unsigned FV_W = 8;  // FP8 value

  // Fields of a tile that the select stage reads.
  typedef struct packed {
    logic [TILE_ELEMS-1:0][FV_W-1:0] vals;
    logic [TILE_ELEMS-1:0]           poison;
    logic [TILE_ELEMS-1:0]           pres;
    logic [TILE_DIM-1:0][VIDX_W-1:0] rbase;
    logic [3:0]                      tcol;
  } qtile_t;

  // One decision over up to NT tiles of a segment.
  typedef struct packed {
    logic                        cand;    // a group is formed
    logic                        close;   // it takes the segment's last quad
    logic [1:0]                  closek;  // tile holding that quad
    logic [2:0]                  nfull;   // tiles taken whole (a prefix)
    logic [TILE_DIM-1:0]         tkn;     // rows taken of the next tile afterwards
    logic [NT-1:0][TILE_DIM-1:0] take;    // rows of each tile in the group
    logic [TILE_DIM-1:0]         rows;    // rows of the group
  } fdec_t;

  // ------------------------------------------------------------ state
  logic   [TILE_DIM-1:0]      tk_r;  // rows of the front's oldest tile already taken
  logic                       bk_r;  // a back stream runs
  logic   [     TDW-1:0]      bw_r;  // back window's first entry (before the next tile)
  logic   [       TDW:0]      bd_r;  // distance of the back's next tile from the head
  logic   [       TDW:0]      nb_r;  // back tiles taken whole (still in the queue)
  logic   [TILE_DIM-1:0]      tkb_r;  // rows of the back's next tile already taken
  logic                       prev_vld_r;  // group decided last had quads
  logic                       prev_bank_r;
  logic   [         7:0]      prev_entry_r;
  logic   [TILE_DIM-1:0]      prev_rows_r;
  logic                       b_vld_r;
  qtile_t [      NT-1:0]      b_t_r;  // tiles of the decided group
  logic   [      NQ-1:0]      b_qv_r;  // quad present
  logic   [      NQ-1:0][1:0] b_qk_r;  // its tile
  logic   [      NQ-1:0][1:0] b_qr_r;  // its row
  grp_t                       b_grp_r;
  logic                       b_dep_r;

  // ------------------------------------------------------------ decision signals
  logic   [      NT-1:0]      fv;  // front tiles usable
  logic   [      NT-1:0]      bv;  // back tiles usable
  ptile_t [      NT-1:0]      bt;  // back tiles
  fdec_t                      fd;
  fdec_t                      bd;
  /* verilator lint_off UNUSEDSIGNAL */  // the chosen stream: its take, rows and close
  fdec_t                      d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       fmarker;
  logic                       f_cand;
  logic                       b_cand;
  logic                       f_dep;
  logic                       b_dep;
  logic                       use_b;
  logic                       dec;
  logic                       dec_f;
  logic                       dec_b;
  logic                       f_close;  // the front closes its segment
  logic                       bk_start;
  ptile_t [      NT-1:0]      st;  // the chosen stream's tiles
  logic   [      NQ-1:0]      qv;
  logic   [      NQ-1:0][1:0] qk;
  logic   [      NQ-1:0][1:0] qr;
  grp_t                       grp_nxt;
  logic                       dep;
  logic   [       TDW:0]      npop;

  function automatic logic [TILE_DIM-1:0] row_mask(input logic [TILE_ELEMS-1:0] pres);
    for (int r = 0; r < TILE_DIM; r++) begin
      row_mask[r] = |pres[TILE_DIM*r+:TILE_DIM];
    end
  endfunction

  // lowest set bit, one-hot
  function automatic logic [TILE_DIM-1:0] lowest(input logic [TILE_DIM-1:0] m);
    return m & (~m + 1'b1);
  endfunction

  // The grouping rule on tiles t[0..NT-1] of one segment (usable as a prefix v), t[0]
  // with rows tk already taken: take each tile's remaining rows in ascending order up to
  // the first row already in the group; close at that row, at the segment's last tile or
  // with four rows. Without one of these in the usable tiles no group is formed (wait).
  function automatic fdec_t decide(input ptile_t [NT-1:0] t, input logic [NT-1:0] v,
                                   input logic [TILE_DIM-1:0] tk);
    fdec_t                o;
    logic                 going;
    logic  [TILE_DIM-1:0] g;
    logic  [TILE_DIM-1:0] rem;
    logic  [TILE_DIM-1:0] c;
    logic  [TILE_DIM-1:0] tkk;
    o     = '0;
    g     = '0;
    going = 1'b1;
    for (int k = 0; k < NT; k++) begin
      if (going) begin
        if (!v[k]) begin
          going = 1'b0;
        end else begin
          rem       = row_mask(t[k].pres) & ((k == 0) ? ~tk : '1);
          c         = rem & g;
          tkk       = (c == '0) ? rem : (rem & (lowest(c) - 1'b1));
          o.take[k] = tkk;
          g         = g | tkk;
          if (c != '0) begin
            o.cand  = 1'b1;
            going   = 1'b0;
            o.nfull = 3'(k);
            o.tkn   = tkk;
          end else if (t[k].seg_last) begin
            o.cand   = 1'b1;
            going    = 1'b0;
            o.nfull  = 3'(k + 1);
            o.close  = 1'b1;
            o.closek = 2'(k);
          end else if (g == '1) begin
            o.cand  = 1'b1;
            going   = 1'b0;
            o.nfull = 3'(k + 1);
          end
        end
      end
    end
    // The oldest tile is always taken whole (its rows differ and the group is empty
    // there), so only a later tile is ever left partly taken (tkn).
    o.rows = g;
    return o;
  endfunction

  // ------------------------------------------------------------ stage A: front
  assign fv      = i_head_valid[NT-1:0];
  assign fd      = decide(i_head[NT-1:0], fv, tk_r);
  assign fmarker = fv[0] && (i_head[0].count == '0);
  assign f_cand  = fmarker || fd.cand;

  // ------------------------------------------------------------ stage A: back
  // Back tile j is entry bw_r + 1 + j; it is usable when held, when it and every window
  // entry before it pass both parity checks, and while the stream runs.
  always_comb begin
    logic ok;
    bv = '0;
    bt = '0;
    ok = bk_r && i_bhead_ok[0];
    for (int j = 0; j < KB; j++) begin
      ok    = ok && i_bhead_ok[j+1] && ((bd_r + (TDW + 1)'(j)) < i_tcnt);
      bv[j] = ok;
      bt[j] = i_bhead[j+1];
    end
  end

  assign bd     = decide(bt, bv, tkb_r);
  // The back stream leaves the job's last segment closing group (its end markers) and
  // null tiles to the front.
  assign b_cand = bd.cand && (bt[0].count != '0) && !(bd.close && bt[bd.closek].job_last);

  // ------------------------------------------------------------ choice
  function automatic logic shares(input logic [TILE_DIM-1:0] rows, input logic bank,
                                  input logic [7:0] entry);
    return prev_vld_r && (prev_bank_r == bank) && (prev_entry_r == entry) &&
        ((prev_rows_r & rows) != '0);
  endfunction

  assign f_dep   = !fmarker && shares(fd.rows, i_head[0].bank, i_head[0].entry);
  assign b_dep   = shares(bd.rows, bt[0].bank, bt[0].entry);
  assign use_b   = b_cand && (!f_cand || (f_dep && !b_dep));
  assign dec     = (f_cand || b_cand) && i_grp_room && !i_flush;
  assign dec_b   = dec && use_b;
  assign dec_f   = dec && !use_b;
  assign f_close = fmarker || fd.close;
  assign d       = use_b ? bd : fd;
  assign dep     = use_b ? b_dep : f_dep;

  // The front closing its segment pops the back's whole tiles with its own.
  always_comb begin
    npop = '0;
    if (dec_f) begin
      if (fmarker) begin
        npop = (TDW + 1)'(1);
      end else begin
        npop = (TDW + 1)'(fd.nfull) + (fd.close ? nb_r : '0);
      end
    end
  end

  // A back stream starts on the segment after the front's when the front's last tile is
  // held, is not the job's last, and the front does not close in this cycle.
  assign bk_start = i_en && !bk_r && i_sl_valid && !i_sl_jl && !(dec_f && f_close);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tk_r       <= '0;
      bk_r       <= 1'b0;
      nb_r       <= '0;
      tkb_r      <= '0;
      prev_vld_r <= 1'b0;
      b_vld_r    <= 1'b0;
    end else begin
      b_vld_r <= dec;
      if (dec) begin
        prev_vld_r <= !(dec_f && fmarker);
      end
      if (dec_f && f_close) begin
        // The back stream becomes the front.
        tk_r  <= tkb_r;
        bk_r  <= 1'b0;
        nb_r  <= '0;
        tkb_r <= '0;
      end else begin
        if (dec_f) begin
          tk_r <= fd.tkn;
        end
        if (bk_start) begin
          bk_r  <= 1'b1;
          nb_r  <= '0;
          tkb_r <= '0;
        end else if (dec_b) begin
          nb_r  <= nb_r + (TDW + 1)'(bd.nfull);
          tkb_r <= bd.tkn;
        end
      end
    end
  end

  // Back window position: its first entry is the tile before the back's next tile.
  always_ff @(posedge i_clk) begin
    if (bk_start) begin
      bw_r <= i_sl_ptr;
      bd_r <= i_sl_off + (TDW + 1)'(1) - (dec_f ? (TDW + 1)'(fd.nfull) : '0);
    end else if (dec_b) begin
      bw_r <= bw_r + TDW'(bd.nfull);
      bd_r <= bd_r + (TDW + 1)'(bd.nfull);
    end else if (dec_f) begin
      bd_r <= bd_r - (TDW + 1)'(fd.nfull);
    end
  end

  // ------------------------------------------------------------ group information
  always_comb begin
    st = use_b ? bt : i_head[NT-1:0];
  end

  always_comb begin
    grp_nxt          = '0;
    grp_nxt.buf_id   = st[0].buf_id;
    grp_nxt.bank     = st[0].bank;
    grp_nxt.entry    = st[0].entry;
    grp_nxt.dtype    = DT_INT8;
    grp_nxt.fp8      = 1'b1;
    grp_nxt.act_e5m2 = i_act_e5m2;
    grp_nxt.wt_e5m2  = i_wt_e5m2;
    if (!use_b && fmarker) begin
      grp_nxt.marker   = 1'b1;
      grp_nxt.job_last = i_head[0].job_last;
      grp_nxt.pg_last  = i_head[0].pg_last;
    end else if (d.close) begin
      grp_nxt.job_last = st[d.closek].job_last;
      grp_nxt.pg_last  = st[d.closek].pg_last;
    end
  end

  // Quad q of the group is the q-th taken (tile, row) pair in stream order: tiles
  // ascending, rows ascending within a tile.
  always_comb begin
    logic [2:0] base;
    logic [2:0] idx;
    qv   = '0;
    qk   = '0;
    qr   = '0;
    base = '0;
    for (int k = 0; k < NT; k++) begin
      idx = base;
      for (int r = 0; r < TILE_DIM; r++) begin
        if (d.take[k][r] && !(!use_b && fmarker)) begin
          qv[idx[1:0]] = 1'b1;
          qk[idx[1:0]] = qk[idx[1:0]] | 2'(k);
          qr[idx[1:0]] = qr[idx[1:0]] | 2'(r);
          idx          = idx + 3'd1;
        end
      end
      base = idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec) begin
      prev_bank_r  <= st[0].bank;
      prev_entry_r <= st[0].entry;
      prev_rows_r  <= d.rows;
      for (int k = 0; k < NT; k++) begin
        for (int j = 0; j < TILE_ELEMS; j++) begin
          b_t_r[k].vals[j] <= st[k].vals[j][FV_W-1:0];
        end
        b_t_r[k].poison <= st[k].poison;
        b_t_r[k].pres   <= st[k].pres;
        b_t_r[k].rbase  <= st[k].rbase;
        b_t_r[k].tcol   <= st[k].tcol;
      end
      b_qv_r  <= qv;
      b_qk_r  <= qk;
      b_qr_r  <= qr;
      b_grp_r <= grp_nxt;
      b_dep_r <= dep;
    end
  end

  // ------------------------------------------------------------ stage B: select
  always_comb begin
    o_grp_slot       = '0;
    o_grp_slot_valid = '0;
    for (int q = 0; q < NQ; q++) begin
      qtile_t                            t;
      logic   [         1:0]             r;
      logic   [TILE_DIM-1:0]             pr;
      logic   [TILE_DIM-1:0][VIDX_W-1:0] idx;
      t      = b_t_r[b_qk_r[q]];
      r      = b_qr_r[q];
      pr     = t.pres[TILE_DIM*r+:TILE_DIM];
      // Value index of column c: the row's base plus the present columns below c.
      idx[0] = t.rbase[r];
      idx[1] = t.rbase[r] + VIDX_W'(pr[0]);
      idx[2] = t.rbase[r] + VIDX_W'(pr[0]) + VIDX_W'(pr[1]);
      idx[3] = t.rbase[r] + VIDX_W'(pr[0]) + VIDX_W'(pr[1]) + VIDX_W'(pr[2]);
      for (int c = 0; c < TILE_DIM; c++) begin
        if (b_qv_r[q] && pr[c]) begin
          o_grp_slot_valid[QS*q+BS*c]  = 1'b1;
          o_grp_slot[QS*q+BS*c].wt     = VAL_W'(t.vals[idx[c]]);
          o_grp_slot[QS*q+BS*c].poison = t.poison[idx[c]];
          o_grp_slot[QS*q+BS*c].row    = r;
          o_grp_slot[QS*q+BS*c].tcol   = t.tcol;
          o_grp_slot[QS*q+BS*c].col    = 2'(c);
        end
      end
    end
  end

  assign o_grp_valid = b_vld_r;
  assign o_grp       = b_grp_r;
  assign o_grp_dep   = b_dep_r;
  assign o_npop      = npop;
  assign o_bptr      = bw_r;
  assign o_idle      = (tk_r == '0) && !bk_r && !b_vld_r;

  // ------------------------------------------------------------ parameter checks
  if (S != NQ * TILE_ELEMS / 2) begin : g_slot_check
    $error("ri_bsch_fquad: FP8 quad packing needs 32 slots (four quads of four FP8 slots)");
  end
  if (H < NT || KB < 1 || KB > NT || TD != (1 << TDW)) begin : g_win_check
    $error("ri_bsch_fquad: the head must show four tiles, the back window 1..4");
  end

`ifndef SYNTHESIS
  // An FP8 K-slice is WIN_CH/4 tile columns, as for INT8.
  a_tcol_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec |-> (32'(st[0].tcol) < CFG.WIN_CH / TILE_DIM))
  else $error("ri_bsch_fquad: tile column beyond the K-slice");
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_vld_r |-> $past(i_grp_room))
  else $error("ri_bsch_fquad: decision without group room");
  a_taken_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tk_r != '0) |-> (fv[0] && (row_mask(
      i_head[0].pres
  ) & ~tk_r) != '0))
  else $error("ri_bsch_fquad: front tile partly taken but no row left");
  a_front_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid[0] && !fmarker) |-> (fd.cand || !i_head_valid[NT-1]))
  else $error("ri_bsch_fquad: four held tiles do not decide a group");
  a_back_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bk_r |-> (bd_r > nb_r && bd_r <= i_tcnt))
  else $error("ri_bsch_fquad: back stream not behind the front segment");
  a_front_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dec_f && fd.close && bk_r) |-> ((TDW + 1)'(fd.nfull) + nb_r == bd_r))
  else $error("ri_bsch_fquad: front segment does not end where the back stream starts");
  a_same_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_b |->
      (bt[0].buf_id == i_head[0].buf_id && bt[0].bank == i_head[0].bank))
  else $error("ri_bsch_fquad: back stream outside the front's job");
  a_sl_beyond :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bk_start |-> (!dec_f || (TDW + 1)'(fd.nfull) <= i_sl_off))
  else $error("ri_bsch_fquad: front pops past its last tile without closing");
  a_no_null_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid[1] && !i_head[0].seg_last) |-> (i_head[1].count != '0))
  else $error("ri_bsch_fquad: null tile inside a segment");
  a_rows_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec |->
      ((d.take[0] & d.take[1]) == '0 && (d.take[0] & d.take[2]) == '0 &&
       (d.take[0] & d.take[3]) == '0 && (d.take[1] & d.take[2]) == '0 &&
       (d.take[1] & d.take[3]) == '0 && (d.take[2] & d.take[3]) == '0))
  else $error("ri_bsch_fquad: two quads of one row in a group");
  a_seg_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dec && (grp_nxt.job_last || grp_nxt.pg_last)) |-> (!use_b && f_close))
  else $error("ri_bsch_fquad: end markers on a group that does not close the front segment");
`endif

endmodule
