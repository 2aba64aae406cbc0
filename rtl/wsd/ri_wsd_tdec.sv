// ri_wsd_tdec: tile decoder of the weight stream decoder. Walks the tiles of the head
// segment (metadata complete in its buffer), up to TPC tiles per cycle, and emits them
// as bundles: consecutive tiles of one segment whose value bytes fit one value window
// (VWIN bytes: TPC dense INT8 or TPC/2 dense BF16 tiles). Position i of the segment is
// tile (cursor tile + i); it belongs to the segment while it exists in the block row and
// its column is below kc0 + i_layer.ks_cols (position 0 always belongs). TPC + 1
// positions are examined per cycle so the tile that ends the segment is seen with the
// segment's last tile, which then carries seg_last (gend in a gend segment, and the job's
// markers on the job's last segment). Each bundle says whether it continues the previous
// one of its segment. Checks per tile, in order: POISON (header or column word),
// POPCOUNT, ZERO_COUNT, COL_RANGE, COL_ORDER, VAL_BYTES (last tile of the block row,
// value bytes = count INT8, 2 x count BF16, ceil(count/2) INT4); the column that ends a
// segment is checked for POISON and COL_RANGE. A failing tile is not delivered, the
// tiles before it are; the report goes out in the same cycle and the top halts the
// decoder. A segment ends only in a cycle without a failed check: its last tile then
// carries the end markers, the segment is popped, the cursor {next tile, value offset, its
// column} is written back and a gend segment's scale record pushed into the scale-record
// queue, whose full flag holds a gend segment's bundles. Handshakes: segment in by valid
// (held by the metadata buffer) and pop; bundles out by valid/ready; scale records out by
// push with i_sc_ready. Latency: combinational from the head buffer to the bundle.
module ri_wsd_tdec
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WBY = WB / 8,
    localparam int unsigned WBYW = $clog2(WBY),
    localparam int unsigned KS = kslice_cols(CFG),
    localparam int unsigned HW = (WBY - 4 + 4 * KS + WBY - 1) / WBY,
    localparam int unsigned CW = (WBY - 2 + 2 * KS + WBY - 1) / WBY,
    localparam int unsigned TPC = CFG.WSD_TPC,
    localparam int unsigned VWIN = TILE_ELEMS * TPC  // value window: TPC dense INT8 tiles
) (
    input  logic                                i_clk,         // clock
    input  logic                                i_rst_n,       // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // bases, kc_total and dtype only
    input  layer_t                              i_layer,       // layer of the running command
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_flush,       // restart at a segment start
    input  logic                                i_halt,        // a check failed: stop
    // head segment and its metadata
    input  logic                                i_mseg_valid,  // metadata complete
    /* verilator lint_off UNUSEDSIGNAL */  // saddr: the metadata fetcher reads the record
    input  wsd_seg_t                            i_mseg,        // segment
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      HW-1:0][  WB-1:0] i_mseg_hdr,    // header words
    input  logic       [      HW-1:0][NSUB-1:0] i_mseg_hpois,  // their poison
    input  logic       [      CW-1:0][  WB-1:0] i_mseg_col,    // column-index words
    input  logic       [      CW-1:0][NSUB-1:0] i_mseg_cpois,  // their poison
    input  logic       [    WBYW-3:0]           i_mseg_hoff,   // first header, dword in word 0
    input  logic       [    WBYW-2:0]           i_mseg_coff,   // second tile's column, halfword
    input  logic       [SUB_BITS-1:0]           i_mseg_sc,     // scale record (gend)
    input  logic                                i_mseg_scp,    // its poison
    output logic                                o_mseg_pop,    // segment done
    output logic                                o_mseg_use,    // head segment used this cycle
    // bundles to the value stage
    output logic                                o_bnd_valid,   // bundle available
    input  logic                                i_bnd_ready,   // bundle taken
    output wsd_bhdr_t                           o_bnd_hdr,     // value bytes of the bundle
    output logic       [     TPC-1:0]           o_bnd_vmask,   // valid tiles, a prefix
    output wsd_btile_t [     TPC-1:0]           o_bnd_tiles,   // tiles
    // scale records to the scale-record queue
    output logic                                o_sc_push,     // record pushed
    input  logic                                i_sc_ready,    // queue has room
    output wsc_t                                o_sc,          // record
    // cursor write-back to the walker
    output logic                                o_wb_valid,    // segment ended
    output wsd_wb_t                             o_wb,          // cursor after the segment
    // status
    output wsd_ferr_t                           o_err,         // failed check (one cycle)
    output logic                                o_idle         // at a segment start
);

  localparam int unsigned NP = TPC + 1;  // positions examined per cycle
  localparam int unsigned HDW = HW * WB / 32;  // header dwords in a buffer
  localparam int unsigned CHW = CW * WB / 16;  // column halfwords in a buffer
  localparam int unsigned PW = $clog2(KS + NP + 1);  // segment position
  localparam int unsigned BSW = 9;  // byte sums within a cycle
  localparam int unsigned RELW = 11;  // value bytes consumed in a segment

  // ------------------------------------------------------------ state
  logic [    PW-1:0]             i0_r;  // position of the first tile not yet delivered
  logic [  RELW-1:0]             rel_r;  // value bytes of the delivered tiles of the segment
  logic [ COL_W-1:0]             pcol_r;  // column of the last delivered tile

  // ------------------------------------------------------------ per position
  logic [    NP-1:0][    PW-1:0] pos;
  logic [    NP-1:0][      31:0] hdr;
  logic [    NP-1:0]             hpois;
  logic [    NP-1:0][ COL_W-1:0] col;
  logic [    NP-1:0]             cpois;
  logic [    NP-1:0][       4:0] pc;
  logic [    NP-1:0][       5:0] nbytes;
  logic [    NP-1:0]             ex;
  logic [    NP-1:0]             hv;
  logic [    NP-1:0]             inseg;
  logic [    NP-1:0][       3:0] terr;  // check failed by the tile at the position
  logic [    NP-1:0][       3:0] xerr;  // check failed by the column ending the segment
  logic [    NP-1:0]             terr_hdr;  // the failing item is the header
  logic [      NP:0][   BSW-1:0] bsum;
  logic [    NP-1:0]             stop;
  logic [TIDX_W-1:0]             rowlen;
  logic [VOFF_W-1:0]             vrem;
  logic [      16:0]             kc_end;
  logic [    PW-1:0]             ks;  // tile columns of the layer's K-slice (BF16: KS / 2)
  logic [    NP-1:0][ COL_W-1:0] prevcol;

  // ------------------------------------------------------------ per position, ahead
  // Cursor and report fields of every position, computed beside the checks so that the
  // decision only selects among them (no adder after the position select).
  logic [    NP-1:0][TIDX_W-1:0] tidx_p;  // tile index
  logic [    NP-1:0][VOFF_W-1:0] voff_p;  // value offset of its first byte
  logic [    NP-1:0][TPOS_W-1:0] tpos_p;  // tile offset in the block row
  logic [    NP-1:0][SPM_AW-1:0] ahdr_p;  // header address
  logic [    NP-1:0][SPM_AW-1:0] acol_p;  // column-index address
  logic [    NP-1:0][       3:0] chk_p;  // check reported if the bundle stops here
  logic [    NP-1:0]             chdr_p;  // the reported item is the header
  logic [VOFF_W-1:0]             vbase;

  // ------------------------------------------------------------ decision
  logic [    NP-1:0]             first;  // the first position that stops the bundle
  logic [    PW-1:0]             n;  // tiles delivered this cycle
  logic                          seg_end;
  logic [    NP-1:0]             endp;  // the stop, it ends the segment, its column passes
  logic                          seg_done;  // the segment ends and no check failed
  logic                          err;
  logic [       3:0]             err_chk;
  logic                          err_hdr;
  logic                          fire;
  logic [ COL_W-1:0]             col_n;
  logic [   BSW-1:0]             bsum_n;
  logic [TIDX_W-1:0]             tidx_n;
  logic [VOFF_W-1:0]             voff_n;
  logic [TPOS_W-1:0]             tpos_n;
  logic [SPM_AW-1:0]             ahdr_n;
  logic [SPM_AW-1:0]             acol_n;

  assign rowlen = i_mseg.tile_end - i_mseg.tile;
  // Value bytes the block row has left before this cycle's tiles; computed beside the
  // header selects so the VAL_BYTES check is only an equality with a byte prefix sum.
  assign vrem   = i_mseg.voff_end - i_mseg.voff - VOFF_W'(rel_r);
  assign ks     = PW'(i_layer.ks_cols);
  assign kc_end = {1'b0, i_mseg.kc0} + 17'(ks);

  // Metadata of each examined position. Header dword and column halfword indices are
  // relative to the first word read for the segment.
  for (genvar k = 0; k < NP; k++) begin : g_pos
    logic [PW+WBYW-1:0] hidx;
    logic [PW+WBYW-1:0] cidx;
    logic [       15:0] cnt16;

    assign pos[k] = i0_r + PW'(k);
    assign hidx   = (PW + WBYW)'(i_mseg_hoff) + (PW + WBYW)'(pos[k]);
    assign cidx   = (PW + WBYW)'(i_mseg_coff) + (PW + WBYW)'(pos[k]) - 1'b1;

    always_comb begin
      hdr[k]   = '0;
      hpois[k] = 1'b0;
      for (int d = 0; d < HDW; d++) begin
        if (32'(hidx) == d) begin
          hdr[k]   = i_mseg_hdr[d/(WB/32)][32*(d%(WB/32))+:32];
          hpois[k] = i_mseg_hpois[d/(WB/32)][(d%(WB/32))/2];
        end
      end
    end

    always_comb begin
      col[k]   = i_mseg.ncol;
      cpois[k] = 1'b0;
      if (pos[k] != '0) begin
        col[k] = '0;
        for (int h = 0; h < CHW; h++) begin
          if (32'(cidx) == h) begin
            col[k]   = i_mseg_col[h/(WB/16)][16*(h%(WB/16))+:16];
            cpois[k] = i_mseg_cpois[h/(WB/16)][(h%(WB/16))/4];
          end
        end
      end
    end

    ri_popcount #(
        .WIDTH(16)
    ) u_pc (
        .i_data (hdr[k][15:0]),
        .o_count(pc[k])
    );

    assign cnt16 = hdr[k][31:16];
    // Value bytes of the tile: INT8 count, BF16 2 x count, INT4 ceil(count / 2).
    always_comb begin
      if (i_layer.wt_int4) begin
        nbytes[k] = 6'((6'(cnt16[4:0]) + 6'd1) >> 1);
      end else if (i_layer.dtype == DT_BF16) begin
        nbytes[k] = {cnt16[4:0], 1'b0};
      end else begin
        nbytes[k] = {1'b0, cnt16[4:0]};
      end
    end
    assign ex[k]      = (TIDX_W'(pos[k]) < rowlen);
    assign hv[k]      = ex[k] && (pos[k] < ks);
    assign inseg[k]   = ex[k] && ((pos[k] == '0) || ({1'b0, col[k]} < kc_end));
    assign prevcol[k] = (k == 0) ? pcol_r : col[(k>0)?k-1 : 0];

    // Tile checks, first failing check reported.
    always_comb begin
      logic last_in_row;
      last_in_row = (TIDX_W'(pos[k]) == rowlen - 1'b1);
      terr[k]     = FMT_NONE;
      terr_hdr[k] = 1'b0;
      if (!hv[k]) begin
        // Position ks inside the K-slice: its column cannot be above the previous one.
        if (cpois[k]) terr[k] = FMT_POISON;
        else if (col[k] >= i_layer.kc_total) terr[k] = FMT_COL_RANGE;
        else terr[k] = FMT_COL_ORDER;
      end else if (hpois[k]) begin
        terr[k]     = FMT_POISON;
        terr_hdr[k] = 1'b1;
      end else if (pos[k] != '0 && cpois[k]) begin
        terr[k] = FMT_POISON;
      end else if (5'(pc[k]) != 5'(cnt16) || cnt16[15:5] != '0) begin
        terr[k]     = FMT_POPCOUNT;
        terr_hdr[k] = 1'b1;
      end else if (cnt16 == '0) begin
        terr[k]     = FMT_ZERO_COUNT;
        terr_hdr[k] = 1'b1;
      end else if (col[k] >= i_layer.kc_total) begin
        terr[k] = FMT_COL_RANGE;
      end else if (pos[k] != '0 && col[k] <= prevcol[k]) begin
        terr[k] = FMT_COL_ORDER;
      end else if (last_in_row && (VOFF_W'(bsum[k+1]) != vrem)) begin
        terr[k]     = FMT_VAL_BYTES;
        terr_hdr[k] = 1'b1;
      end
    end

    // Checks of the column that ends the segment (a tile of a later K-slice).
    always_comb begin
      xerr[k] = FMT_NONE;
      if (ex[k] && !inseg[k]) begin
        if (cpois[k]) xerr[k] = FMT_POISON;
        else if (col[k] >= i_layer.kc_total) xerr[k] = FMT_COL_RANGE;
      end
    end
  end

  // Value bytes before each position in this cycle.
  assign bsum[0] = '0;
  for (genvar k = 0; k < NP; k++) begin : g_bsum
    assign bsum[k+1] = bsum[k] + BSW'(nbytes[k]);
  end

  // A position stops the bundle when it ends the segment, fails a check, is the
  // look-ahead position, or its values overflow the value window.
  always_comb begin
    for (int k = 0; k < NP; k++) begin
      stop[k] = !inseg[k] || (terr[k] != FMT_NONE) || (k == TPC) || (bsum[k+1] > BSW'(VWIN));
    end
  end

  // Position fields ahead of the decision.
  // The segment's first tile gives one full-width base per field; each position adds
  // only its small offset (the same sums modulo the field widths).
  logic [TPOS_W-1:0] tpos0;  // tile offset of position 0 in the block row
  logic [SPM_AW-1:0] ahdr0;  // header address of position 0
  logic [SPM_AW-1:0] acol0;  // column-index address of position 0

  assign vbase = i_mseg.voff + VOFF_W'(rel_r);
  assign tpos0 = i_mseg.tpos0;
  assign ahdr0 = i_layer.wt_hdr_base + SPM_AW'({i_mseg.tile, 2'b00});
  assign acol0 = i_layer.wt_col_base + SPM_AW'({i_mseg.tile, 1'b0});
  for (genvar k = 0; k < NP; k++) begin : g_ahead
    assign tidx_p[k] = i_mseg.tile + TIDX_W'(pos[k]);
    assign voff_p[k] = vbase + VOFF_W'(bsum[k]);
    assign tpos_p[k] = tpos0 + TPOS_W'(pos[k]);
    assign ahdr_p[k] = ahdr0 + SPM_AW'({pos[k], 2'b00});
    assign acol_p[k] = acol0 + SPM_AW'({pos[k], 1'b0});
    always_comb begin
      chk_p[k]  = FMT_NONE;
      chdr_p[k] = 1'b0;
      if (!inseg[k]) begin
        chk_p[k] = xerr[k];
      end else if (k < TPC) begin
        chk_p[k]  = terr[k];
        chdr_p[k] = terr_hdr[k];
      end
    end
  end

  // The first stopping position, one-hot (the look-ahead position always stops), and the
  // tiles delivered before it.
  always_comb begin
    logic any;
    any = 1'b0;
    n   = '0;
    for (int k = 0; k < NP; k++) begin
      first[k] = stop[k] && !any;
      any      = any || stop[k];
      n        = n | (first[k] ? PW'(k) : '0);
    end
  end

  // AND-OR selects of the stopping position's fields.
  always_comb begin
    col_n   = '0;
    bsum_n  = '0;
    seg_end = 1'b0;
    err_chk = FMT_NONE;
    err_hdr = 1'b0;
    tidx_n  = '0;
    voff_n  = '0;
    tpos_n  = '0;
    ahdr_n  = '0;
    acol_n  = '0;
    for (int k = 0; k < NP; k++) begin
      col_n   = col_n | (first[k] ? col[k] : '0);
      bsum_n  = bsum_n | (first[k] ? bsum[k] : '0);
      seg_end = seg_end | (first[k] && !inseg[k]);
      err_chk = err_chk | (first[k] ? chk_p[k] : '0);
      err_hdr = err_hdr | (first[k] && chdr_p[k]);
      tidx_n  = tidx_n | (first[k] ? tidx_p[k] : '0);
      voff_n  = voff_n | (first[k] ? voff_p[k] : '0);
      tpos_n  = tpos_n | (first[k] ? tpos_p[k] : '0);
      ahdr_n  = ahdr_n | (first[k] ? ahdr_p[k] : '0);
      acol_n  = acol_n | (first[k] ? acol_p[k] : '0);
    end
  end

  assign err = (err_chk != FMT_NONE);
  // When the column that ends the segment fails its check the segment does not end: its
  // last tile leaves without seg_last, gend, job_last and pg_last, as the pop, the
  // write-back and the scale-record push are withheld (the abort's flush then drops the
  // segment and releases the window buffer and the accumulator bank). Per position, so
  // that the markers need no select: seg_done is seg_end && !err, and the tile before
  // position k is the segment's last when endp[k].
  for (genvar k = 0; k < NP; k++) begin : g_endp
    assign endp[k] = first[k] && !inseg[k] && (xerr[k] == FMT_NONE);
  end
  assign seg_done = (endp != '0);
  // A bundle of a gend segment waits while the scale-record queue is full (the queue is
  // sized so that this does not happen in a stream, see the unit chapter).
  assign fire = i_mseg_valid && !i_halt && i_bnd_ready && (!i_mseg.gend || i_sc_ready);

  // ------------------------------------------------------------ outputs
  assign o_bnd_valid = i_mseg_valid && !i_halt && (!i_mseg.gend || i_sc_ready) &&
      (i_mseg.null_seg || n != '0);
  assign o_mseg_pop = fire && (i_mseg.null_seg || seg_done);
  assign o_mseg_use = fire;

  always_comb begin
    o_bnd_hdr.addr   = i_layer.wt_val_base + SPM_AW'(i_mseg.voff) + SPM_AW'(rel_r);
    o_bnd_hdr.nbytes = i_mseg.null_seg ? '0 : (BOFF_W + 1)'(bsum_n);
    // The previous bundle of the segment ends at the byte before this one's first byte.
    o_bnd_hdr.cont   = (rel_r != '0);
    for (int k = 0; k < TPC; k++) begin
      logic last;
      last                    = endp[k+1];
      o_bnd_vmask[k]          = (PW'(k) < n);
      o_bnd_tiles[k].pattern  = hdr[k][15:0];
      o_bnd_tiles[k].count    = hdr[k][20:16];
      o_bnd_tiles[k].tcol     = col[k][3:0] - i_mseg.kc0[3:0];
      o_bnd_tiles[k].entry    = i_mseg.entry;
      o_bnd_tiles[k].seg_last = last;
      o_bnd_tiles[k].gend     = last && i_mseg.gend;
      o_bnd_tiles[k].job_last = last && i_mseg.job_last;
      o_bnd_tiles[k].pg_last  = last && i_mseg.job_last && i_mseg.pg_last;
      o_bnd_tiles[k].buf_id   = i_mseg.buf_id;
      o_bnd_tiles[k].bank     = i_mseg.bank;
      o_bnd_tiles[k].boff     = BOFF_W'(bsum[k]);
    end
    // Null tile: the markers of a job whose last segment is empty, or the group end of a
    // block row without a tile in the K-slice of a gend job (then with the job's markers
    // only for the job's last entry).
    if (i_mseg.null_seg) begin
      o_bnd_vmask             = '0;
      o_bnd_vmask[0]          = 1'b1;
      o_bnd_tiles[0]          = '0;
      o_bnd_tiles[0].entry    = i_mseg.entry;
      o_bnd_tiles[0].seg_last = 1'b1;
      o_bnd_tiles[0].gend     = i_mseg.gend;
      o_bnd_tiles[0].job_last = i_mseg.job_last;
      o_bnd_tiles[0].pg_last  = i_mseg.job_last && i_mseg.pg_last;
      o_bnd_tiles[0].buf_id   = i_mseg.buf_id;
      o_bnd_tiles[0].bank     = i_mseg.bank;
    end
  end

  assign o_wb_valid = fire && !i_mseg.null_seg && seg_done;

  // Scale record of a gend segment, with the bundle that holds its last (or null) tile.
  assign o_sc_push  = fire && i_mseg.gend && (i_mseg.null_seg || seg_done);
  always_comb begin
    o_sc        = '0;
    o_sc.poison = i_mseg_scp;
    o_sc.entry  = i_mseg.entry;
    for (int r = 0; r < ACC_ROWS; r++) begin
      o_sc.scale[r] = i_mseg_sc[16*r+:16];
    end
  end
  always_comb begin
    o_wb.entry = i_mseg.entry;
    o_wb.tile  = tidx_n;
    o_wb.voff  = voff_n;
    o_wb.ncol  = col_n;
    o_wb.epoch = i_mseg.epoch;
  end

  always_comb begin
    o_err       = '0;
    o_err.valid = fire && !i_mseg.null_seg && err;
    o_err.check = err_chk;
    o_err.brow  = i_mseg.brow;
    o_err.tpos  = tpos_n;
    o_err.addr  = err_hdr ? ahdr_n : acol_n;
  end

  // ------------------------------------------------------------ position state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      i0_r  <= '0;
      rel_r <= '0;
    end else if (fire && !i_mseg.null_seg && !err) begin
      i0_r  <= seg_end ? '0 : i0_r + n;
      rel_r <= seg_end ? '0 : rel_r + RELW'(bsum_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && n != '0) begin
      pcol_r <= prevcol[0];
      for (int k = 0; k < TPC; k++) begin
        if (n == PW'(k + 1)) begin
          pcol_r <= col[k];
        end
      end
    end
  end

  assign o_idle = (i0_r == '0);

  // ------------------------------------------------------------ parameter checks
  if (KS > 16) begin : g_ks_check
    $error("ri_wsd_tdec: K-slice wider than tile_t.tcol");
  end
  if (TPC < 1 || TPC > 4) begin : g_tpc_check
    $error("ri_wsd_tdec: WSD_TPC must be 1..4");
  end
  if (VWIN > (1 << BOFF_W)) begin : g_vwin_check
    $error("ri_wsd_tdec: value window wider than the bundle byte offsets");
  end

`ifndef SYNTHESIS
  logic [TPC-1:0] gend_mask;  // tiles of the bundle that end a weight group
  logic [TPC-1:0] last_mask;  // tiles of the bundle that end their segment
  logic [TPC-1:0] mark_bad;  // gend, job_last or pg_last on a tile without seg_last
  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      gend_mask[k] = o_bnd_tiles[k].gend && o_bnd_tiles[k].seg_last;
      last_mask[k] = o_bnd_tiles[k].seg_last;
      mark_bad[k]  = !o_bnd_tiles[k].seg_last &&
          (o_bnd_tiles[k].gend || o_bnd_tiles[k].job_last || o_bnd_tiles[k].pg_last);
    end
  end
  a_pos0_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mseg_valid && !i_mseg.null_seg) |-> inseg[0])
  else $error("ri_wsd_tdec: segment position outside the segment");
  a_bundle_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bnd_valid |->
      32'(o_bnd_hdr.nbytes) <= VWIN)
  else $error("ri_wsd_tdec: bundle exceeds the value window");
  a_vmask_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bnd_valid |->
      ((o_bnd_vmask & (o_bnd_vmask + 1'b1)) == '0))
  else $error("ri_wsd_tdec: bundle tiles not a prefix");
  a_sc_with_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sc_push |-> (o_bnd_valid && i_bnd_ready && (o_bnd_vmask & gend_mask) != '0))
  else $error("ri_wsd_tdec: scale record pushed without its group-end tile");
  a_gend_has_sc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fire && (o_bnd_vmask & gend_mask) != '0) |-> o_sc_push)
  else $error("ri_wsd_tdec: group-end tile without its scale record");
  a_pop_with_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mseg_pop |-> (o_bnd_valid && i_bnd_ready && (o_bnd_vmask & last_mask) != '0))
  else $error("ri_wsd_tdec: segment popped without its last tile");
  a_last_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fire && (o_bnd_vmask & last_mask) != '0) |-> o_mseg_pop)
  else $error("ri_wsd_tdec: segment-end tile delivered without the segment's pop");
  a_marks_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bnd_valid |-> ((o_bnd_vmask & mark_bad) == '0))
  else $error("ri_wsd_tdec: end marker on a tile that does not end its segment");
  a_seg_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_done == (seg_end && !err))
  else $error("ri_wsd_tdec: segment end and check report disagree");
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fire && !i_mseg.null_seg && !err) |-> (n != '0))
  else $error("ri_wsd_tdec: no tile delivered without an error");
`endif

endmodule
