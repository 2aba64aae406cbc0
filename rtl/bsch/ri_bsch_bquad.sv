// ri_bsch_bquad: BF16 quad packer of the bitmap scheduler (Vision-inference, 8 BF16 slots
// as two quads). A quad is one non-empty row of a tile; quads follow stream order (tile
// after tile, rows ascending). Stage A (decision) looks at the two oldest tiles of the
// tile queue: a group takes the next quad and the quad after it when that quad is in the
// same segment and has a different row; otherwise it closes with one quad. When the next
// quad is the last of a tile that does not end its segment, the decision waits for the
// following tile, so the grouping depends on the data alone. A null tile (count 0) makes
// a marker group. Stage A also marks a group that shares an accumulator (bank, entry,
// row) with the group before it in stream order (o_grp_dep), for the FP32 spacing at
// issue. Stage B (select) places column c of quad q on slot index 16q + 4c: value, its
// poison, row tag, tile column and c; absent positions and the other slot indices are
// zero. INT4: the group that takes the last quad of a seg_last tile with gend (or its
// null tile) takes the head scale record (o_wsc_take), held until one is there.
// Handshakes: o_npop tiles per cycle; groups by i_grp_room (room for two more groups;
// low also while the layer is INT8). Latency: head tile to group two cycles.
module ri_bsch_bquad
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned NPW = 3  // pop count width
) (
    input  logic             i_clk,             // clock
    input  logic             i_rst_n,           // synchronous reset, active low
    input  logic             i_flush,           // drop the decided group
    // two oldest tiles of the tile queue
    input  ptile_t [    1:0] i_head,            // oldest tiles, stream order
    input  logic   [    1:0] i_head_valid,      // held tiles, a prefix
    output logic   [NPW-1:0] o_npop,            // tiles taken this cycle, 0..2
    // INT4 scale record at the head of the scheduler's record buffer
    input  logic             i_wsc_valid,       // a record is held
    /* verilator lint_off UNUSEDSIGNAL */  // entry: assertion only
    input  wsc_t             i_wsc,             // the record (poison includes its parity)
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_wsc_take,        // the closing group of a gend segment takes it
    // groups
    input  logic             i_grp_room,        // consumer can take two groups
    output logic             o_grp_valid,       // a group is complete
    output grp_t             o_grp,             // group information
    output logic             o_grp_dep,         // shares an accumulator with the last
    output logic   [  S-1:0] o_grp_slot_valid,  // present positions
    output slot_t  [  S-1:0] o_grp_slot,        // slots
    // status
    output logic             o_idle             // no tile partly taken, no group
);

  localparam int unsigned NQ = 2;  // quads per group
  localparam int unsigned QS = S / NQ;  // INT8 slot indices per quad (16)
  localparam int unsigned BS = QS / TILE_DIM;  // slot index step of a column (4)

  // ------------------------------------------------------------ state
  logic   [TILE_DIM-1:0]      tk_r;  // rows of the oldest tile already taken
  logic                       prev_vld_r;  // last group in stream order had quads
  logic                       prev_bank_r;
  logic   [         7:0]      prev_entry_r;
  logic   [TILE_DIM-1:0]      prev_rows_r;
  logic                       b_vld_r;
  ptile_t [         1:0]      b_t_r;  // tiles of the decided group
  logic   [      NQ-1:0]      b_qv_r;  // quad present
  logic   [      NQ-1:0]      b_qsrc_r;  // quad from tile 1
  logic   [      NQ-1:0][1:0] b_qrow_r;  // quad row
  grp_t                       b_grp_r;
  logic                       b_dep_r;

  // ------------------------------------------------------------ decision signals
  logic   [TILE_DIM-1:0]      rm0;  // rows of tile 0 not yet taken
  logic   [TILE_DIM-1:0]      rm1;  // rows of tile 1
  logic   [TILE_DIM-1:0]      a_oh;
  logic   [TILE_DIM-1:0]      b0_oh;
  logic   [TILE_DIM-1:0]      b1_oh;
  logic                       marker;
  logic                       two_in_0;  // two quads left in tile 0
  logic                       cand;  // a group can be formed from the tiles held
  logic                       dec;  // a group is decided
  logic   [     NPW-1:0]      npop_c;  // tiles and rows taken when it is decided
  logic   [TILE_DIM-1:0]      tk_c;
  logic                       seg_close;  // the group takes its segment's last quad
  logic                       gend_close;  // and that segment ends a weight group
  logic   [      NQ-1:0]      qv;
  logic   [      NQ-1:0]      qsrc;
  logic   [      NQ-1:0][1:0] qrow;
  logic   [     NPW-1:0]      npop;
  logic   [TILE_DIM-1:0]      tk_nxt;
  logic   [TILE_DIM-1:0]      rows;  // rows of the decided group
  grp_t                       grp_nxt;
  logic                       dep;

  function automatic logic [TILE_DIM-1:0] row_mask(input logic [TILE_ELEMS-1:0] pres);
    for (int r = 0; r < TILE_DIM; r++) begin
      row_mask[r] = |pres[TILE_DIM*r+:TILE_DIM];
    end
  endfunction

  // lowest set bit, one-hot
  function automatic logic [TILE_DIM-1:0] lowest(input logic [TILE_DIM-1:0] m);
    return m & (~m + 1'b1);
  endfunction

  // index of a one-hot row (bit 0 gives index 0 and is not read)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] oh_idx(input logic [TILE_DIM-1:0] oh);
    return {oh[3] | oh[2], oh[3] | oh[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ stage A: decision
  assign rm0      = row_mask(i_head[0].pres) & ~tk_r;
  assign rm1      = row_mask(i_head[1].pres);
  assign a_oh     = lowest(rm0);
  assign b0_oh    = lowest(rm0 & ~a_oh);
  assign b1_oh    = lowest(rm1);
  assign marker   = (i_head[0].count == '0);
  assign two_in_0 = (b0_oh != '0);

  // Quads taken, tiles popped and the row state of the oldest tile.
  always_comb begin
    cand   = 1'b0;
    qv     = '0;
    qsrc   = '0;
    qrow   = '0;
    npop_c = '0;
    tk_c   = tk_r;
    if (i_head_valid[0]) begin
      if (marker) begin
        cand   = 1'b1;
        npop_c = NPW'(1);
      end else if (two_in_0) begin
        cand    = 1'b1;
        qv      = 2'b11;
        qrow[0] = oh_idx(a_oh);
        qrow[1] = oh_idx(b0_oh);
        if ((rm0 & ~a_oh & ~b0_oh) == '0) begin
          npop_c = NPW'(1);
          tk_c   = '0;
        end else begin
          tk_c = tk_r | a_oh | b0_oh;
        end
      end else if (i_head[0].seg_last || (i_head_valid[1] && b1_oh == a_oh)) begin
        // Last quad of the segment, or the next quad has the same row: one quad.
        cand    = 1'b1;
        qv      = 2'b01;
        qrow[0] = oh_idx(a_oh);
        npop_c  = NPW'(1);
        tk_c    = '0;
      end else if (i_head_valid[1]) begin
        cand    = 1'b1;
        qv      = 2'b11;
        qsrc[1] = 1'b1;
        qrow[0] = oh_idx(a_oh);
        qrow[1] = oh_idx(b1_oh);
        if ((rm1 & ~b1_oh) == '0) begin
          npop_c = NPW'(2);
          tk_c   = '0;
        end else begin
          npop_c = NPW'(1);
          tk_c   = b1_oh;
        end
      end
      // Otherwise the next tile of the segment has not arrived: wait.
    end
  end

  // The segment's last quad: tile 1 (seg_last) taken whole, or tile 0 (seg_last) popped
  // without a quad of tile 1; a null tile is always seg_last. A gend segment closes only
  // with its scale record at hand.
  always_comb begin
    if (npop_c == NPW'(2)) begin
      seg_close  = i_head[1].seg_last;
      gend_close = i_head[1].seg_last && i_head[1].gend;
    end else begin
      seg_close  = (npop_c == NPW'(1)) && !qsrc[1] && i_head[0].seg_last;
      gend_close = seg_close && i_head[0].gend;
    end
  end

  assign dec        = cand && i_grp_room && !i_flush && (!gend_close || i_wsc_valid);
  assign npop       = dec ? npop_c : '0;
  assign tk_nxt     = dec ? tk_c : tk_r;
  assign o_wsc_take = dec && gend_close;

  // Group information; the end markers ride on the group that takes the seg_last
  // tile's last quad.
  always_comb begin
    grp_nxt        = '0;
    grp_nxt.buf_id = i_head[0].buf_id;
    grp_nxt.bank   = i_head[0].bank;
    grp_nxt.entry  = i_head[0].entry;
    grp_nxt.dtype  = DT_BF16;
    grp_nxt.marker = marker;
    if (npop_c == NPW'(2)) begin
      grp_nxt.job_last = i_head[1].seg_last && i_head[1].job_last;
      grp_nxt.pg_last  = i_head[1].seg_last && i_head[1].pg_last;
    end else if (npop_c == NPW'(1) && !qsrc[1]) begin
      grp_nxt.job_last = i_head[0].seg_last && i_head[0].job_last;
      grp_nxt.pg_last  = i_head[0].seg_last && i_head[0].pg_last;
    end
    if (gend_close) begin
      grp_nxt.gend      = 1'b1;
      grp_nxt.scale     = i_wsc.scale;
      grp_nxt.sc_poison = i_wsc.poison;
    end
  end

  // FP32 spacing: the group before in stream order updated one of these accumulators.
  always_comb begin
    rows = '0;
    for (int q = 0; q < NQ; q++) begin
      if (qv[q]) begin
        rows[qrow[q]] = 1'b1;
      end
    end
    dep = prev_vld_r && !marker && (prev_bank_r == i_head[0].bank) &&
        (prev_entry_r == i_head[0].entry) && ((prev_rows_r & rows) != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tk_r       <= '0;
      prev_vld_r <= 1'b0;
      b_vld_r    <= 1'b0;
    end else begin
      tk_r    <= tk_nxt;
      b_vld_r <= dec;
      if (dec) begin
        prev_vld_r <= !marker;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec) begin
      prev_bank_r  <= i_head[0].bank;
      prev_entry_r <= i_head[0].entry;
      prev_rows_r  <= rows;
      b_t_r        <= i_head;
      b_qv_r       <= qv;
      b_qsrc_r     <= qsrc;
      b_qrow_r     <= qrow;
      b_grp_r      <= grp_nxt;
      b_dep_r      <= dep;
    end
  end

  // ------------------------------------------------------------ stage B: select
  /* verilator lint_off UNUSEDSIGNAL */  // t: the fields of a BF16 quad only
  always_comb begin
    o_grp_slot       = '0;
    o_grp_slot_valid = '0;
    for (int q = 0; q < NQ; q++) begin
      ptile_t                            t;
      logic   [         1:0]             r;
      logic   [TILE_DIM-1:0]             pr;
      logic   [TILE_DIM-1:0][VIDX_W-1:0] idx;
      t      = b_qsrc_r[q] ? b_t_r[1] : b_t_r[0];
      r      = b_qrow_r[q];
      pr     = t.pres[TILE_DIM*r+:TILE_DIM];
      // Value index of column c: the row's base plus the present columns below c.
      idx[0] = t.rbase[r];
      idx[1] = t.rbase[r] + VIDX_W'(pr[0]);
      idx[2] = t.rbase[r] + VIDX_W'(pr[0]) + VIDX_W'(pr[1]);
      idx[3] = t.rbase[r] + VIDX_W'(pr[0]) + VIDX_W'(pr[1]) + VIDX_W'(pr[2]);
      for (int c = 0; c < TILE_DIM; c++) begin
        if (b_qv_r[q] && pr[c]) begin
          o_grp_slot_valid[QS*q+BS*c]  = 1'b1;
          o_grp_slot[QS*q+BS*c].wt     = t.vals[idx[c]];
          o_grp_slot[QS*q+BS*c].poison = t.poison[idx[c]];
          o_grp_slot[QS*q+BS*c].row    = r;
          o_grp_slot[QS*q+BS*c].tcol   = t.tcol;
          o_grp_slot[QS*q+BS*c].col    = 2'(c);
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign o_grp_valid = b_vld_r;
  assign o_grp       = b_grp_r;
  assign o_grp_dep   = b_dep_r;
  assign o_npop      = npop;
  assign o_idle      = (tk_r == '0) && !b_vld_r;

  // ------------------------------------------------------------ parameter checks
  if (S != NQ * TILE_ELEMS) begin : g_slot_check
    $error("ri_bsch_bquad: BF16 quad packing needs 32 slots (two quads of four BF16 slots)");
  end

`ifndef SYNTHESIS
  // A BF16 K-slice is WIN_CH/8 tile columns (checked for tiles the BF16 decision takes).
  a_tcol_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec |-> (32'(i_head[0].tcol) < CFG.WIN_CH / (2 * TILE_DIM)))
  else $error("ri_bsch_bquad: tile column beyond the BF16 K-slice");
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_vld_r |-> $past(i_grp_room))
  else $error("ri_bsch_bquad: decision without group room");
  a_taken_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tk_r != '0) |-> (i_head_valid[0] && (rm0 != '0) && i_head[0].count != '0))
  else $error("ri_bsch_bquad: oldest tile partly taken but no row left");
  a_no_null_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid[1] && !i_head[0].seg_last) |-> (i_head[1].count != '0))
  else $error("ri_bsch_bquad: null tile inside a segment");
  a_wsc_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wsc_take |-> (i_wsc.entry == i_head[0].entry))
  else $error("ri_bsch_bquad: scale record of another entry than the segment's");
  a_seg_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dec && (grp_nxt.job_last || grp_nxt.pg_last)) |-> seg_close)
  else $error("ri_bsch_bquad: end markers on a group that does not close its segment");
  a_quad_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dec && qv == 2'b11) |-> (qrow[0] != qrow[1]))
  else $error("ri_bsch_bquad: two quads of one row in a group");
  a_same_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec && qsrc[1]) |->
      (i_head[1].entry == i_head[0].entry && i_head[1].bank == i_head[0].bank &&
       i_head[1].buf_id == i_head[0].buf_id))
  else $error("ri_bsch_bquad: group mixes segments");
`endif

endmodule
