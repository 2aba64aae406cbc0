// ri_bsch_fhalf: FP8 half packer of the bitmap scheduler (Sensor-hub, two FP8 slots). A
// group is one quad (one non-empty tile row), issued as its halves in order: half h holds
// column positions 2h and 2h + 1, position 2h + k on FP8 slot k (INT8 slot index 2k), and
// takes one cycle when it has a non-zero. Each decision takes the next half of the oldest
// tile: its first non-zero is value off_r (element elem[off_r]), the second, when the
// half has both positions, value off_r + 1. grp.bpos = 2h, grp.qlast on the quad's last
// half; only that half of the segment's last quad carries job_last and pg_last. A null
// tile (count 0) makes a marker item. Stage A also marks a quad of one half whose
// accumulator (bank, entry, row) had the quad sum just before it in stream order
// (o_grp_dep), for the FP32 spacing at issue. Stage B registers the item. Handshakes:
// o_npop tiles per cycle; items by i_grp_room (room for two more; low unless the layer is
// FP8). Latency: head tile to item two cycles.
module ri_bsch_fhalf
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_SENSOR,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned NPW = 3  // pop count width
) (
    input  logic             i_clk,             // clock
    input  logic             i_rst_n,           // synchronous reset, active low
    input  logic             i_flush,           // drop the decided item
    input  logic             i_act_e5m2,        // layer activation format
    input  logic             i_wt_e5m2,         // layer weight format
    // oldest tile of the tile queue
    /* verilator lint_off UNUSEDSIGNAL */  // row bases: quad packing only
    input  ptile_t           i_head,            // oldest tile
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_head_valid,      // it is held
    output logic   [NPW-1:0] o_npop,            // tiles taken this cycle, 0..1
    // items (one half each)
    input  logic             i_grp_room,        // consumer can take two items
    output logic             o_grp_valid,       // an item is complete
    output grp_t             o_grp,             // group information, bpos, qlast
    output logic             o_grp_dep,         // quad sum right after its predecessor
    output logic   [  S-1:0] o_grp_slot_valid,  // slot indices 0 and 2
    output slot_t  [  S-1:0] o_grp_slot,        // slots
    // status
    output logic             o_idle             // no tile partly taken, no item
);

  localparam int unsigned FV_W = 8;  // FP8 value

  // ------------------------------------------------------------ state
  logic  [VIDX_W-1:0] off_r;  // non-zeros of the oldest tile already issued
  logic               prev_vld_r;  // last item in stream order was a quad's last half
  logic               prev_bank_r;
  logic  [       7:0] prev_entry_r;
  logic  [       1:0] prev_row_r;
  logic               b_vld_r;
  grp_t               b_grp_r;
  logic               b_dep_r;
  logic  [       1:0] b_sv_r;  // FP8 slot k carries a value
  slot_t [       1:0] b_slot_r;

  // ------------------------------------------------------------ decision signals
  logic               dec;
  logic               marker;
  logic  [       3:0] elem;  // first non-zero of the half
  logic  [       1:0] row;
  logic               h;  // half
  logic               p_lo;  // position 2h present
  logic               p_hi;  // position 2h + 1 present
  logic  [VIDX_W-1:0] n;  // non-zeros in the half (1 or 2)
  logic  [       4:0] nxt;  // value index after the half
  logic               last_in_tile;
  logic               qfirst;
  logic               qlast;
  logic               dep;
  grp_t               grp_nxt;
  slot_t [       1:0] slot_nxt;

  // ------------------------------------------------------------ stage A: decision
  // off_r always points at the first non-zero of a half: halves are taken whole.
  assign marker       = (i_head.count == '0);
  assign elem         = i_head.elem[off_r];
  assign row          = elem[3:2];
  assign h            = elem[1];
  assign p_lo         = !elem[0];
  assign p_hi         = elem[0] || i_head.pres[{row, h, 1'b1}];
  assign n            = VIDX_W'(p_lo) + VIDX_W'(p_hi);
  assign nxt          = 5'(off_r) + 5'(n);
  assign last_in_tile = (nxt >= i_head.count);
  assign qlast        = last_in_tile || (i_head.elem[4'(nxt)][3:2] != row);
  assign qfirst       = (off_r == '0) || (i_head.elem[off_r-1'b1][3:2] != row);
  assign dec          = i_head_valid && i_grp_room && !i_flush;
  assign o_npop       = (dec && (marker || last_in_tile)) ? NPW'(1) : '0;

  always_comb begin
    grp_nxt          = '0;
    grp_nxt.buf_id   = i_head.buf_id;
    grp_nxt.bank     = i_head.bank;
    grp_nxt.entry    = i_head.entry;
    grp_nxt.dtype    = DT_INT8;
    grp_nxt.marker   = marker;
    grp_nxt.fp8      = 1'b1;
    grp_nxt.act_e5m2 = i_act_e5m2;
    grp_nxt.wt_e5m2  = i_wt_e5m2;
    if (marker || last_in_tile) begin
      grp_nxt.job_last = i_head.seg_last && i_head.job_last;
      grp_nxt.pg_last  = i_head.seg_last && i_head.pg_last;
    end
    if (!marker) begin
      grp_nxt.bpos  = {h, 1'b0};
      grp_nxt.qlast = qlast;
    end
  end

  // Position 2h + k on FP8 slot k: the half's first value goes to the slot of its own
  // position, the second (when both are present) to slot 1.
  always_comb begin
    logic [VIDX_W-1:0] j1;
    j1       = off_r + VIDX_W'(p_lo);
    slot_nxt = '0;
    if (p_lo) begin
      slot_nxt[0].wt     = VAL_W'(i_head.vals[off_r][FV_W-1:0]);
      slot_nxt[0].poison = i_head.poison[off_r];
      slot_nxt[0].row    = row;
      slot_nxt[0].tcol   = i_head.tcol;
      slot_nxt[0].col    = {h, 1'b0};
    end
    if (p_hi) begin
      slot_nxt[1].wt     = VAL_W'(i_head.vals[j1][FV_W-1:0]);
      slot_nxt[1].poison = i_head.poison[j1];
      slot_nxt[1].row    = row;
      slot_nxt[1].tcol   = i_head.tcol;
      slot_nxt[1].col    = {h, 1'b1};
    end
  end

  // A quad of one half completes one cycle after the quad before it.
  assign dep = !marker && qfirst && qlast && prev_vld_r && (prev_bank_r == i_head.bank) &&
      (prev_entry_r == i_head.entry) && (prev_row_r == row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      off_r      <= '0;
      prev_vld_r <= 1'b0;
      b_vld_r    <= 1'b0;
    end else begin
      b_vld_r <= dec;
      if (dec) begin
        off_r <= (marker || last_in_tile) ? '0 : VIDX_W'(nxt);
        if (marker || qlast) begin
          prev_vld_r <= !marker;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec) begin
      if (qlast) begin
        prev_bank_r  <= i_head.bank;
        prev_entry_r <= i_head.entry;
        prev_row_r   <= row;
      end
      b_grp_r  <= grp_nxt;
      b_dep_r  <= dep;
      b_sv_r   <= marker ? 2'b00 : {p_hi, p_lo};
      b_slot_r <= marker ? '0 : slot_nxt;
    end
  end

  // ------------------------------------------------------------ stage B: item
  always_comb begin
    o_grp_slot          = '0;
    o_grp_slot_valid    = '0;
    o_grp_slot[0]       = b_slot_r[0];
    o_grp_slot[2]       = b_slot_r[1];
    o_grp_slot_valid[0] = b_sv_r[0];
    o_grp_slot_valid[2] = b_sv_r[1];
  end

  assign o_grp_valid = b_vld_r;
  assign o_grp       = b_grp_r;
  assign o_grp_dep   = b_dep_r;
  assign o_idle      = (off_r == '0) && !b_vld_r;

  // ------------------------------------------------------------ parameter checks
  if (S != TILE_DIM) begin : g_slot_check
    $error("ri_bsch_fhalf: two FP8 slots per lane need 4 slots");
  end

`ifndef SYNTHESIS
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_vld_r |-> $past(i_grp_room))
  else $error("ri_bsch_fhalf: decision without item room");
  a_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (off_r != '0) |-> (i_head_valid && 5'(off_r) < i_head.count))
  else $error("ri_bsch_fhalf: tile offset beyond its count");
  a_half_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid && !marker && elem[0]) |-> !i_head.pres[{
    row, h, 1'b0
  }])
  else $error("ri_bsch_fhalf: half started on its second position with the first present");
  a_half_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_head_valid && !marker) |-> (nxt <= i_head.count))
  else $error("ri_bsch_fhalf: half beyond the tile's non-zeros");
`endif

endmodule
