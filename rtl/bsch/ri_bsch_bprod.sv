// ri_bsch_bprod: BF16 product packer of the bitmap scheduler (Sensor-hub, one BF16 slot).
// A group is one quad (one non-empty tile row) and is issued as one product per cycle in
// column order: each cycle takes the next non-zero of the oldest tile in bitmap order
// (the j-th non-zero is value j, element elem[j]), sets grp.bpos to its column and
// grp.qlast on the last non-zero of its row. Only the quad's last product carries the
// segment's job_last and pg_last. A null tile (count 0) makes a marker item. Stage A
// (decision) also marks a single-product quad whose accumulator (bank, entry, row) had
// the quad sum just before it in stream order (o_grp_dep), for the FP32 spacing at issue:
// both quad sums would otherwise complete in consecutive cycles. INT4: the segment's last
// item (with job_last/pg_last) takes the head scale record when the segment ends a weight
// group (o_wsc_take), held until one is there. Stage B registers the item on slot index
// 0 (other indices zero). Handshakes: o_npop tiles per cycle; items by i_grp_room (room
// for two more; low also while the layer is INT8). Latency: head tile to item 2 cycles.
module ri_bsch_bprod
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
    // oldest tile of the tile queue
    /* verilator lint_off UNUSEDSIGNAL */  // present bits and row bases: quad packing only
    input  ptile_t           i_head,            // oldest tile
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_head_valid,      // it is held
    output logic   [NPW-1:0] o_npop,            // tiles taken this cycle, 0..1
    // INT4 scale record at the head of the scheduler's record buffer
    input  logic             i_wsc_valid,       // a record is held
    /* verilator lint_off UNUSEDSIGNAL */  // entry: assertion only
    input  wsc_t             i_wsc,             // the record (poison includes its parity)
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_wsc_take,        // the segment's last item takes it
    // items (one product each)
    input  logic             i_grp_room,        // consumer can take two items
    output logic             o_grp_valid,       // an item is complete
    output grp_t             o_grp,             // group information, bpos, qlast
    output logic             o_grp_dep,         // quad sum right after its predecessor
    output logic   [  S-1:0] o_grp_slot_valid,  // slot index 0 carries a product
    output slot_t  [  S-1:0] o_grp_slot,        // slots
    // status
    output logic             o_idle             // no tile partly taken, no item
);

  // ------------------------------------------------------------ state
  logic  [VIDX_W-1:0] off_r;  // non-zeros of the oldest tile already issued
  logic               prev_vld_r;  // last item in stream order was a quad's last product
  logic               prev_bank_r;
  logic  [       7:0] prev_entry_r;
  logic  [       1:0] prev_row_r;
  logic               b_vld_r;
  grp_t               b_grp_r;
  logic               b_dep_r;
  logic               b_sv_r;
  slot_t              b_slot_r;

  // ------------------------------------------------------------ decision signals
  logic               dec;
  logic               marker;
  logic               last_in_tile;
  logic               qfirst;
  logic               qlast;
  logic  [       3:0] elem;
  logic  [       1:0] row;
  logic               dep;
  logic               gend_close;  // last item of a segment that ends a weight group
  grp_t               grp_nxt;
  slot_t              slot_nxt;

  // ------------------------------------------------------------ stage A: decision
  assign marker       = (i_head.count == '0);
  assign elem         = i_head.elem[off_r];
  assign row          = elem[3:2];
  assign last_in_tile = (5'(off_r) + 5'd1 >= i_head.count);
  assign qlast        = last_in_tile || (i_head.elem[off_r+1'b1][3:2] != row);
  assign qfirst       = (off_r == '0) || (i_head.elem[off_r-1'b1][3:2] != row);
  assign gend_close   = (marker || last_in_tile) && i_head.seg_last && i_head.gend;
  assign dec          = i_head_valid && i_grp_room && !i_flush && (!gend_close || i_wsc_valid);
  assign o_wsc_take   = dec && gend_close;
  assign o_npop       = (dec && (marker || last_in_tile)) ? NPW'(1) : '0;

  always_comb begin
    grp_nxt        = '0;
    grp_nxt.buf_id = i_head.buf_id;
    grp_nxt.bank   = i_head.bank;
    grp_nxt.entry  = i_head.entry;
    grp_nxt.dtype  = DT_BF16;
    grp_nxt.marker = marker;
    if (marker || last_in_tile) begin
      grp_nxt.job_last = i_head.seg_last && i_head.job_last;
      grp_nxt.pg_last  = i_head.seg_last && i_head.pg_last;
    end
    if (!marker) begin
      grp_nxt.bpos  = elem[1:0];
      grp_nxt.qlast = qlast;
    end
    if (gend_close) begin
      grp_nxt.gend      = 1'b1;
      grp_nxt.scale     = i_wsc.scale;
      grp_nxt.sc_poison = i_wsc.poison;
    end
  end

  always_comb begin
    slot_nxt        = '0;
    slot_nxt.wt     = i_head.vals[off_r];
    slot_nxt.poison = i_head.poison[off_r];
    slot_nxt.row    = row;
    slot_nxt.tcol   = i_head.tcol;
    slot_nxt.col    = elem[1:0];
  end

  // A quad of one product completes one cycle after the quad before it.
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
        off_r <= (marker || last_in_tile) ? '0 : off_r + 1'b1;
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
      b_sv_r   <= !marker;
      b_slot_r <= marker ? '0 : slot_nxt;
    end
  end

  // ------------------------------------------------------------ stage B: item
  always_comb begin
    o_grp_slot          = '0;
    o_grp_slot_valid    = '0;
    o_grp_slot[0]       = b_slot_r;
    o_grp_slot_valid[0] = b_sv_r;
  end

  assign o_grp_valid = b_vld_r;
  assign o_grp       = b_grp_r;
  assign o_grp_dep   = b_dep_r;
  assign o_idle      = (off_r == '0) && !b_vld_r;

  // ------------------------------------------------------------ parameter checks
  if (S != TILE_DIM) begin : g_slot_check
    $error("ri_bsch_bprod: one BF16 slot per lane needs 4 slots");
  end

`ifndef SYNTHESIS
  // A BF16 K-slice is WIN_CH/8 tile columns (checked for tiles the BF16 decision takes).
  a_tcol_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec |-> (32'(i_head.tcol) < CFG.WIN_CH / (2 * TILE_DIM)))
  else $error("ri_bsch_bprod: tile column beyond the BF16 K-slice");
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_vld_r |-> $past(i_grp_room))
  else $error("ri_bsch_bprod: decision without item room");
  a_wsc_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wsc_take |-> (i_wsc.entry == i_head.entry))
  else $error("ri_bsch_bprod: scale record of another entry than the segment's");
  a_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (off_r != '0) |-> (i_head_valid && 5'(off_r) < i_head.count))
  else $error("ri_bsch_bprod: tile offset beyond its count");
`endif

endmodule
