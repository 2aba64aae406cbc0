// ri_bsch_pack: INT8 slot packer of the bitmap scheduler. Stage A (decision) looks at
// the H oldest tiles of the tile queue (ri_bsch_tq): it takes non-zeros in
// stream order from the open group's segment (up to and including the first seg_last
// tile) until the group's NUM_SLOTS slots are full, splitting a tile when needed
// (prefix sums of the available counts). The group closes only when it is full or the
// segment's last non-zero is taken; otherwise it stays open and waits for more tiles,
// so grouping depends on the data alone, never on arrival times. A marker-only tile
// (count 0) closes a group with no valid slot. Stage B (select) moves each taken
// non-zero into its slot (slot s takes element j0 + s - lo of the tile owning s) and
// merges the slots filled in earlier cycles; a closing group goes out with its slots
// valid as a prefix. Handshakes: o_npop tiles leave the queue per cycle; groups by
// i_grp_room (the consumer can take two more groups, one from stage B and one decided
// in this cycle; low also while the layer is BF16). INT4: the group that takes a seg_last
// tile with gend takes the head scale record (o_wsc_take) onto grp.gend/scale/sc_poison;
// without a record it is not decided (held). Latency: head tile to group two cycles.
module ri_bsch_pack
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned TD = 1 << $clog2(3 * CFG.WSD_TPC + 2),  // tile queue depth
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned TPC = CFG.WSD_TPC,
    localparam int unsigned H = TPC + 2,  // tiles examined per decision
    localparam int unsigned TDW = $clog2(TD)
) (
    input  logic           i_clk,             // clock
    input  logic           i_rst_n,           // synchronous reset, active low
    input  logic           i_flush,           // drop the open group
    // oldest tiles of the tile queue
    input  ptile_t [H-1:0] i_head,            // oldest tiles, stream order
    input  logic   [H-1:0] i_head_valid,      // held tiles, a prefix
    output logic   [TDW:0] o_npop,            // tiles taken this cycle
    // INT4 scale record at the head of the scheduler's record buffer
    input  logic           i_wsc_valid,       // a record is held
    /* verilator lint_off UNUSEDSIGNAL */  // entry: assertion only
    input  wsc_t           i_wsc,             // the record (poison includes its parity)
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           o_wsc_take,        // the closing group of a gend segment takes it
    // groups
    input  logic           i_grp_room,        // consumer can take two groups
    output logic           o_grp_valid,       // a group closes
    output grp_t           o_grp,             // group information
    output logic   [S-1:0] o_grp_slot_valid,  // valid slots, a prefix
    output slot_t  [S-1:0] o_grp_slot,        // slots
    // status
    output logic           o_idle             // no group open
);

  localparam int unsigned SW = $clog2(S + 1);  // slot count 0..S
  localparam int unsigned PSW = $clog2(H * TILE_ELEMS + 1);  // prefix sums

  // ------------------------------------------------------------ state
  logic   [   3:0]          off_r;  // non-zeros of the oldest tile already taken
  logic   [SW-1:0]          f_r;  // slots of the open group already filled
  logic                     b_vld_r;
  logic                     b_close_r;
  logic   [SW-1:0]          b_fend_r;
  ptile_t [ H-1:0]          b_t_r;
  logic   [ H-1:0][ SW-1:0] b_lo_r;
  logic   [ H-1:0][ SW-1:0] b_hi_r;
  logic   [ H-1:0][    3:0] b_j0_r;
  grp_t                     b_grp_r;
  slot_t  [ S-1:0]          gr_r;  // slots of the open group filled in earlier cycles

  // ------------------------------------------------------------ combinational signals
  ptile_t [ H-1:0]          ht;
  logic   [ H-1:0]          hvalid;
  logic   [ H-1:0][PSW-1:0] avail;
  logic   [ H-1:0]          incl;
  logic   [   H:0][PSW-1:0] psum;
  logic   [ H-1:0]          full;
  logic   [ H-1:0]          part;
  logic   [SW-1:0]          space;
  logic   [SW-1:0]          taken;
  logic                     seg_end;
  logic                     gend_close;  // the seg_last tile taken ends a weight group
  logic                     close;
  logic                     adv;
  logic   [ TDW:0]          npop;
  logic   [   3:0]          off_nxt;
  grp_t                     grp_nxt;
  slot_t  [ S-1:0]          merged;
  logic   [ S-1:0]          hit_any;

  // ------------------------------------------------------------ stage A: decision
  assign ht     = i_head;
  assign hvalid = i_head_valid;

  // Tiles of the open group's segment: up to and including the first seg_last tile.
  always_comb begin
    logic ended;
    ended = 1'b0;
    for (int k = 0; k < H; k++) begin
      incl[k]  = hvalid[k] && !ended;
      avail[k] = PSW'(ht[k].count) - ((k == 0) ? PSW'(off_r) : '0);
      if (hvalid[k] && ht[k].seg_last) begin
        ended = 1'b1;
      end
    end
  end

  assign psum[0] = '0;
  for (genvar k = 0; k < H; k++) begin : g_psum
    assign psum[k+1] = psum[k] + (incl[k] ? avail[k] : '0);
  end

  assign space = SW'(S) - f_r;

  always_comb begin
    seg_end    = 1'b0;
    gend_close = 1'b0;
    for (int k = 0; k < H; k++) begin
      full[k] = incl[k] && (psum[k+1] <= PSW'(space));
      part[k] = incl[k] && (psum[k] < PSW'(space)) && (psum[k+1] > PSW'(space));
      if (full[k] && ht[k].seg_last) begin
        seg_end    = 1'b1;
        gend_close = ht[k].gend;
      end
    end
  end

  assign taken      = (psum[H] >= PSW'(space)) ? space : SW'(psum[H]);
  assign close      = (psum[H] >= PSW'(space)) || seg_end;
  // A gend segment closes only with its scale record at hand.
  assign adv        = i_grp_room && !i_flush && (!gend_close || i_wsc_valid);
  assign o_wsc_take = adv && gend_close;

  always_comb begin
    npop    = '0;
    off_nxt = '0;
    for (int k = 0; k < H; k++) begin
      npop = npop + (TDW + 1)'(full[k]);
      if (part[k]) begin
        off_nxt = (k == 0) ? off_r + 4'(space) : 4'(PSW'(space) - psum[k]);
      end
    end
    if (!adv) begin
      npop    = '0;
      off_nxt = off_r;
    end
  end

  always_comb begin
    grp_nxt        = '0;
    grp_nxt.buf_id = ht[0].buf_id;
    grp_nxt.bank   = ht[0].bank;
    grp_nxt.entry  = ht[0].entry;
    grp_nxt.dtype  = DT_INT8;
    for (int k = H - 1; k >= 0; k--) begin
      if (full[k] && ht[k].seg_last) begin
        grp_nxt.job_last = ht[k].job_last;
        grp_nxt.pg_last  = ht[k].pg_last;
      end
    end
    if (gend_close) begin
      grp_nxt.gend      = 1'b1;
      grp_nxt.scale     = i_wsc.scale;
      grp_nxt.sc_poison = i_wsc.poison;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      off_r   <= '0;
      f_r     <= '0;
      b_vld_r <= 1'b0;
    end else begin
      off_r   <= off_nxt;
      b_vld_r <= adv && (taken != '0 || close);
      if (adv) begin
        f_r <= close ? '0 : f_r + taken;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      b_close_r <= close;
      b_fend_r  <= f_r + taken;
      b_grp_r   <= grp_nxt;
      for (int k = 0; k < H; k++) begin
        b_t_r[k]  <= ht[k];
        b_j0_r[k] <= (k == 0) ? off_r : '0;
        b_lo_r[k] <= '0;
        b_hi_r[k] <= '0;
        if (incl[k] && psum[k] < PSW'(space)) begin
          b_lo_r[k] <= f_r + SW'(psum[k]);
          b_hi_r[k] <= (psum[k+1] > PSW'(space)) ? SW'(S) : f_r + SW'(psum[k+1]);
        end
      end
    end
  end

  // ------------------------------------------------------------ stage B: select
  always_comb begin
    for (int s = 0; s < S; s++) begin
      slot_t sel;
      sel        = '0;
      hit_any[s] = 1'b0;
      for (int k = 0; k < H; k++) begin
        logic [3:0] idx;
        idx = b_j0_r[k] + 4'(SW'(s) - b_lo_r[k]);
        if (SW'(s) >= b_lo_r[k] && SW'(s) < b_hi_r[k]) begin
          hit_any[s] = 1'b1;
          sel.wt     = sel.wt | b_t_r[k].vals[idx];
          sel.poison = sel.poison | b_t_r[k].poison[idx];
          sel.row    = sel.row | b_t_r[k].elem[idx][3:2];
          sel.col    = sel.col | b_t_r[k].elem[idx][1:0];
          sel.tcol   = sel.tcol | b_t_r[k].tcol;
        end
      end
      merged[s] = hit_any[s] ? sel : gr_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_vld_r) begin
      gr_r <= merged;
    end
  end

  assign o_grp_valid = b_vld_r && b_close_r;
  assign o_grp_slot  = merged;
  always_comb begin
    o_grp        = b_grp_r;
    o_grp.marker = (b_fend_r == '0);
    for (int s = 0; s < S; s++) begin
      o_grp_slot_valid[s] = (SW'(s) < b_fend_r);
    end
  end

  assign o_npop = npop;
  assign o_idle = (f_r == '0) && (off_r == '0) && !b_vld_r;

  // ------------------------------------------------------------ parameter checks
  if ((S & (S - 1)) != 0 || S < 4 || S > 128) begin : g_slot_check
    $error("ri_bsch_pack: NUM_SLOTS must be a power of two in 4..128");
  end
  if (TPC < 1 || TPC > 4) begin : g_tpc_check
    $error("ri_bsch_pack: WSD_TPC must be 1..4");
  end

`ifndef SYNTHESIS
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_vld_r |-> $past(i_grp_room))
  else $error("ri_bsch_pack: decision without group room");
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(f_r) < S)
  else $error("ri_bsch_pack: open group full but not closed");
  a_wsc_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wsc_take |-> (i_wsc.entry == grp_nxt.entry))
  else $error("ri_bsch_pack: scale record of another entry than the segment's");
  a_head_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (off_r != '0) |-> (hvalid[0] && 5'(off_r) < ht[0].count))
  else $error("ri_bsch_pack: split tile offset beyond its count");
`endif

endmodule
