// ri_vpp_pool_org: window origins and base addresses of a pool job's pixels, for the
// pooling reader. Pixel p of the job is the p-th pixel in raster order from (i_oy0,
// i_ox0), wrapping at i_out_w; its window origin is (oy*stride - pad_top, ox*stride -
// pad_left) and its base address in_base + origin_y*row_pitch + origin_x*pix_pitch
// (addresses wrap at SPM_AW bits). After i_start, while i_run is high, one pixel per
// cycle through three stages: origin, the two products (one 17 x 20 multiply each), the
// sum; all NUM_LANES pixels are computed (the reader ignores those past npix). The
// results are flip-flops, stable from o_done until the next i_start; pixel p is written
// p cycles after o_first rises (i_run held), so a reader taking pixel p at least p + 1
// cycles after o_first never sees it unwritten.
// Latency: o_first 4, o_done NUM_LANES + 3 cycles of i_run after i_start. No handshake.
module ri_vpp_pool_org
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned L   = CFG.NUM_LANES,
    localparam int unsigned CW  = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_start,      // a job starts (pulse)
    input  logic [    CW-1:0]             i_oy0,        // with i_start
    input  logic [    CW-1:0]             i_ox0,
    input  logic                          i_run,        // compute the next pixel
    // layer fields, held during the job
    input  logic [       1:0]             i_stride,
    input  logic [       2:0]             i_pad_top,
    input  logic [       2:0]             i_pad_left,
    input  logic [      15:0]             i_out_w,
    input  logic [      19:0]             i_row_pitch,
    input  logic [      15:0]             i_pix_pitch,
    input  logic [SPM_AW-1:0]             i_in_base,
    // per pixel
    output logic                          o_done,       // every pixel is computed
    output logic                          o_first,      // pixel 0 is computed
    output logic [     L-1:0][      CW:0] o_iy0,        // window origin row (signed)
    output logic [     L-1:0][      CW:0] o_ix0,        // window origin column (signed)
    output logic [     L-1:0][SPM_AW-1:0] o_base        // byte address of the origin
);

  localparam int unsigned PW = 5;  // pixel counter
  localparam int unsigned PIW = clog2(L);
  localparam int unsigned MW = SPM_AW + CW + 2;  // product width

  logic        [ PW-1:0]             su_pix_r;
  logic        [ CW-1:0]             su_oy_r;
  logic        [ CW-1:0]             su_ox_r;
  logic                              su_last_r;
  logic                              su_done_r;
  logic                              su_first_r;
  logic signed [   CW:0]             su_iy0;
  logic signed [   CW:0]             su_ix0;
  logic                              su_v1_r;
  logic                              su_v2_r;
  logic        [PIW-1:0]             su_p1_r;
  logic        [PIW-1:0]             su_p2_r;
  logic signed [   CW:0]             su_iy1_r;
  logic signed [   CW:0]             su_ix1_r;
  /* verilator lint_off UNUSEDSIGNAL */  // addresses wrap at SPM_AW bits
  logic signed [ MW-1:0]             su_my2_r;
  logic signed [ MW-1:0]             su_mx2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  L-1:0][      CW:0] iy0_r;
  logic        [  L-1:0][      CW:0] ix0_r;
  logic        [  L-1:0][SPM_AW-1:0] base_r;

  if (L > (1 << (PW - 1))) begin : g_bad_lanes
    $error("ri_vpp_pool_org: NUM_LANES above the pixel counter width");
  end

  // stage 1: origin
  always_comb begin
    su_iy0 = $signed({1'b0, (i_stride == 2'd2) ? {su_oy_r[CW-2:0], 1'b0} : su_oy_r}) -
        $signed({{(CW - 2) {1'b0}}, i_pad_top});
    su_ix0 = $signed({1'b0, (i_stride == 2'd2) ? {su_ox_r[CW-2:0], 1'b0} : su_ox_r}) -
        $signed({{(CW - 2) {1'b0}}, i_pad_left});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      su_v1_r    <= 1'b0;
      su_v2_r    <= 1'b0;
      su_first_r <= 1'b0;
    end else begin
      su_v1_r <= i_run && !su_last_r;
      su_v2_r <= su_v1_r;
      if (su_v2_r && su_p2_r == '0) su_first_r <= 1'b1;
    end
  end

  // stage 2: products; stage 3: sum (datapath, loaded with their valids)
  always_ff @(posedge i_clk) begin
    su_p1_r  <= su_pix_r[PIW-1:0];
    su_iy1_r <= su_iy0;
    su_ix1_r <= su_ix0;
    su_p2_r  <= su_p1_r;
    su_my2_r <= MW'(su_iy1_r * $signed({1'b0, i_row_pitch}));
    su_mx2_r <= MW'(su_ix1_r * $signed({1'b0, i_pix_pitch}));
    if (su_v1_r) begin
      iy0_r[su_p1_r] <= su_iy1_r;
      ix0_r[su_p1_r] <= su_ix1_r;
    end
    if (su_v2_r) begin
      base_r[su_p2_r] <= i_in_base + SPM_AW'(su_my2_r) + SPM_AW'(su_mx2_r);
    end
  end

  // pixel walk in raster order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      su_pix_r  <= '0;
      su_oy_r   <= '0;
      su_ox_r   <= '0;
      su_last_r <= 1'b0;
      su_done_r <= 1'b0;
    end else if (i_start) begin
      su_pix_r  <= '0;
      su_oy_r   <= i_oy0;
      su_ox_r   <= i_ox0;
      su_last_r <= 1'b0;
      su_done_r <= 1'b0;
    end else if (i_run) begin
      su_done_r <= su_last_r && !su_v1_r && !su_v2_r;
      if (!su_last_r) begin
        su_pix_r  <= su_pix_r + PW'(1);
        su_last_r <= (su_pix_r == PW'(L - 1));
        if (su_ox_r == i_out_w - 16'd1) begin
          su_ox_r <= '0;
          su_oy_r <= su_oy_r + 16'd1;
        end else begin
          su_ox_r <= su_ox_r + 16'd1;
        end
      end
    end
  end

  assign o_done  = su_done_r;
  assign o_first = su_first_r;
  assign o_iy0   = iy0_r;
  assign o_ix0   = ix0_r;
  assign o_base  = base_r;

`ifndef SYNTHESIS
  a_start_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !o_done)
  else $error("ri_vpp_pool_org: done right after a start");
  // Once pixel 0 is out, the walk goes on one pixel per cycle: i_run stays high.
  a_run_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
    o_first && !o_done |-> i_run)
  else $error("ri_vpp_pool_org: walk paused after the first pixel");
`endif

endmodule
