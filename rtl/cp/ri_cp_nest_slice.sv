// ri_cp_nest_slice: weight-job fields of one K-slice for the loop nest (dataflow chapter,
// Loop nest). Registered in the nest's NS_PREP state from the slice position: the
// pixel group's last slice (kc0 + KS >= kc_total), the depthwise block-row range (a
// slice inside one tap streams the pass entries of its channels' block rows, clamped to
// the pass; other slices every entry), and with INT4 weights the group end and group
// index. gend: the slice is the last of its weight group, ((kc0 + KS) mod G/4) == 0 from
// the low bits of kc0 + KS (KS divides G/4, both powers of two), or the group's last
// slice. grp: counts the group ends pushed since the pixel group's first slice (no
// divide). A gend job of a depthwise layer streams the union (lowest first entry,
// highest last entry) of the ranges of its group's slices, kept incrementally over the
// slices pushed; every other job streams its own range. Outputs are registers or one
// 8-bit compare and select of registers.
module ri_cp_nest_slice
  import ri_cfg_pkg::*;
  import ri_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_prep,     // NS_PREP: register the slice's fields
    input  logic          i_group,    // NS_GROUP: a pixel group starts at slice 0
    input  logic          i_push,     // the slice's fill and weight job are pushed
    /* verilator lint_off UNUSEDSIGNAL */  // the shape and INT4 fields only
    input  layer_t        i_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [ 4:0] i_ks,       // tile columns per K-slice (layer.ks_cols)
    input  logic   [ 7:0] i_ch,       // K elements per K-slice (4 * i_ks)
    input  logic   [16:0] i_kc0,      // first tile column of the slice
    input  logic   [16:0] i_ci0,      // channel of its first K element, below Cp
    input  logic   [ 2:0] i_ky0,      // tap of its first K element
    input  logic   [ 2:0] i_kx0,
    input  logic   [15:0] i_br_base,  // first block row of the pass
    input  logic   [ 7:0] i_nent,     // entries of the pass
    output logic          o_last,     // the pixel group's last slice
    output logic   [ 7:0] o_br_lo,    // first pass entry streamed
    output logic   [ 7:0] o_br_hi,    // last pass entry streamed, inclusive
    output logic          o_gend,     // INT4: the slice ends its weight group
    output logic   [15:0] o_grp       // INT4: weight group index of the slice
);

  logic        last_r;
  logic        last_nxt;
  logic [ 7:0] br_lo_r;
  logic [ 7:0] br_hi_r;
  logic [ 7:0] br_lo_nxt;
  logic [ 7:0] br_hi_nxt;
  logic        gend_r;
  logic        gend_nxt;
  logic [15:0] grp_r;
  logic [ 7:0] u_lo_r;  // union of the group's earlier slices (0xFF / 0: none yet)
  logic [ 7:0] u_hi_r;

  // Depthwise: a slice inside one tap covers channels ci0 .. ci0+ch-1, i.e. block rows
  // ci0/4 .. ci0/4+ks-1; the job streams their intersection with the pass. An empty
  // intersection clamps to one entry that has no tile in the slice (costs no value read).
  always_comb begin
    logic               last_tap;
    logic               in_tap;
    logic signed [17:0] rel_lo;
    logic signed [17:0] rel_hi;
    logic signed [17:0] top;
    logic        [ 5:0] gmask;  // G/4 - 1 = (8 << gsel) - 1
    last_tap = (i_ky0 == i_layer.kh - 3'd1) && (i_kx0 == i_layer.kw - 3'd1);
    in_tap   = (i_ci0 + 17'(i_ch) <= 17'(i_layer.cp)) || last_tap;
    rel_lo   = 18'(i_ci0 >> 2) - 18'(i_br_base);
    rel_hi   = rel_lo + 18'(i_ks) - 18'sd1;
    top      = 18'(i_nent) - 18'sd1;
    last_nxt = (i_kc0 + 17'(i_ks) >= 17'(i_layer.kc_total));
    if (i_layer.mode == MODE_DEPTHWISE && in_tap) begin
      br_lo_nxt = (rel_lo < 0) ? 8'd0 : (rel_lo > top) ? top[7:0] : rel_lo[7:0];
      br_hi_nxt = (rel_hi < 0) ? 8'd0 : (rel_hi > top) ? top[7:0] : rel_hi[7:0];
    end else begin
      br_lo_nxt = 8'd0;
      br_hi_nxt = top[7:0];
    end
    gmask    = 6'((7'd8 << i_layer.gsel) - 7'd1);
    gend_nxt = i_layer.wt_int4 && (last_nxt || (((i_kc0[5:0] + 6'(i_ks)) & gmask) == 6'd0));
  end

  always_ff @(posedge i_clk) begin
    if (i_prep) begin
      last_r  <= last_nxt;
      br_lo_r <= br_lo_nxt;
      br_hi_r <= br_hi_nxt;
      gend_r  <= gend_nxt;
    end
  end

  // Group index and union, per pixel group.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_group) begin
      grp_r  <= '0;
      u_lo_r <= 8'hFF;
      u_hi_r <= 8'h00;
    end else if (i_push) begin
      if (gend_r) begin
        grp_r  <= grp_r + 16'd1;
        u_lo_r <= 8'hFF;
        u_hi_r <= 8'h00;
      end else begin
        u_lo_r <= (br_lo_r < u_lo_r) ? br_lo_r : u_lo_r;
        u_hi_r <= (br_hi_r > u_hi_r) ? br_hi_r : u_hi_r;
      end
    end
  end

  assign o_last  = last_r;
  assign o_gend  = gend_r;
  assign o_grp   = grp_r;
  assign o_br_lo = (gend_r && u_lo_r < br_lo_r) ? u_lo_r : br_lo_r;
  assign o_br_hi = (gend_r && u_hi_r > br_hi_r) ? u_hi_r : br_hi_r;

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // INT4: the slice width divides G/4 (both powers of two), the group index is
  // kc0 * 4 / G, and no group end without INT4 weights.
  a_ks_divides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && i_layer.wt_int4 |-> i_ks != '0 && (i_ks & (i_ks - 5'd1)) == '0 &&
      ((7'd8 << i_layer.gsel) & 7'(i_ks - 5'd1)) == '0);
  a_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prep |-> i_ch == {1'b0, i_ks, 2'b00});
  a_grp_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && i_layer.wt_int4 |-> 17'(grp_r) == (i_kc0 >> (3 + i_layer.gsel)));
  a_gend_int4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && gend_r |-> i_layer.wt_int4);
  a_last_gend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && i_layer.wt_int4 && last_r |-> gend_r);
`endif

endmodule
