// ri_awin_setup: layer constants and per-fill position setup of the activation window.
// Layer constants (stride and dilation steps of the pitches, the padding offset
// pad_top*row_pitch + pad_left*pix_pitch) are registered from i_layer in two stages;
// fills are set up only from three cycles after the last change of the layer fields they
// depend on. The position setup takes the fill command at the head of the queue (pop when
// idle and the constants are settled) and computes the fill context: the origin
// in_base - padding offset from the fill's own in_base, and by shift-and-add over the
// bits of oy0, ox0, ky0 and kx0, one bit per cycle, all four in parallel, stopping after
// the highest set bit: 1 pop cycle, max(1, bits) multiply cycles and 2 summing cycles.
// When (in_base, oy0, ox0) equals that of the previous fill the row and pixel addresses
// are reused and only the tap bits are walked (at most 3 multiply cycles). The context is
// held (o_ctx_valid) until i_ctx_take; setup of the next fill starts in the cycle after.
// It runs while the run generator walks the previous fill, so it adds no cycles between
// fills of 6 or more cycles (the K-slices of a pixel group) or of 20 or more cycles (any
// fill). Channel counts and the first channel's offset are in bytes: two per BF16 element.
module ri_awin_setup
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_awin_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,        // abandon the fill being set up
    /* verilator lint_off UNUSEDSIGNAL */  // uses the address and channel fields only
    input  layer_t    i_layer,        // stable while the command runs
    /* verilator lint_on UNUSEDSIGNAL */
    // fill command queue head
    input  logic      i_head_valid,
    output logic      o_head_pop,
    input  win_fill_t i_head,
    input  logic      i_head_poison,  // head failed its data-field parity check
    // fill context to the run generator
    output logic      o_ctx_valid,
    input  logic      i_ctx_take,
    output awin_ctx_t o_ctx,
    // layer constants
    output awin_lc_t  o_lc,
    output logic      o_busy          // a fill is being set up or its context is held
);

  localparam int unsigned AW = SPM_AW;
  localparam int unsigned SETTLE = 2;  // register stages of the layer constants
  localparam int unsigned SETTLE_W = 2;
  localparam int unsigned PITCH_W = 16;  // in_pix_pitch field width
  localparam int unsigned DIL_W = 4;  // dil field width
  localparam int unsigned PAD_W = 3;  // pad_top / pad_left field width
  localparam int unsigned LKEY_W = AW + PITCH_W + 2 + DIL_W + 2 * PAD_W;
  localparam int unsigned FKEY_W = AW + 2 * DIM_W;  // {in_base, oy0, ox0} of a fill

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,  // waiting for a fill command
    ST_MUL   = 3'd1,  // shift-and-add, one multiplier bit per cycle
    ST_SUM1  = 3'd2,  // row address, tap offset, coordinates
    ST_SUM2  = 3'd3,  // pixel address, offset of the first element
    ST_READY = 3'd4   // context valid, waiting for the run generator
  } st_e;

  // ---------------------------------------------------------------- layer constants
  logic     [  LKEY_W-1:0] lkey;
  logic     [  LKEY_W-1:0] lkey_r;
  logic                    lchg;
  logic     [SETTLE_W-1:0] settle_r;
  logic     [SETTLE_W-1:0] settle_nxt;
  logic     [      AW-1:0] pp;
  logic     [      AW-1:0] rp;
  logic     [      AW-1:0] dpp_nxt;
  logic     [      AW-1:0] drp_nxt;
  logic     [      AW-1:0] ptrp_nxt;
  logic     [      AW-1:0] plpp_nxt;
  logic     [      AW-1:0] ptrp_r;
  logic     [      AW-1:0] plpp_r;
  awin_lc_t                lca_r;  // first stage (padoff not yet valid)
  awin_lc_t                lc_r;

  always_comb begin
    lkey = {
      i_layer.in_row_pitch,
      i_layer.in_pix_pitch,
      i_layer.stride,
      i_layer.dil,
      i_layer.pad_top,
      i_layer.pad_left
    };
    lchg = (lkey != lkey_r);
    pp = AW'(i_layer.in_pix_pitch);
    rp = i_layer.in_row_pitch;
  end

  // Products of a pitch with a 3- or 4-bit layer field: a sum of shifted pitches.
  always_comb begin
    dpp_nxt  = (i_layer.dil[0] ? pp : '0) + (i_layer.dil[1] ? (pp << 1) : '0)
             + (i_layer.dil[2] ? (pp << 2) : '0) + (i_layer.dil[3] ? (pp << 3) : '0);
    drp_nxt  = (i_layer.dil[0] ? rp : '0) + (i_layer.dil[1] ? (rp << 1) : '0)
             + (i_layer.dil[2] ? (rp << 2) : '0) + (i_layer.dil[3] ? (rp << 3) : '0);
    ptrp_nxt = (i_layer.pad_top[0] ? rp : '0) + (i_layer.pad_top[1] ? (rp << 1) : '0)
             + (i_layer.pad_top[2] ? (rp << 2) : '0);
    plpp_nxt = (i_layer.pad_left[0] ? pp : '0) + (i_layer.pad_left[1] ? (pp << 1) : '0)
             + (i_layer.pad_left[2] ? (pp << 2) : '0);
  end

  always_ff @(posedge i_clk) begin
    lca_r.s2     <= (i_layer.stride == 2'd2);
    lca_r.spp    <= (i_layer.stride == 2'd2) ? (pp << 1) : pp;
    lca_r.srp    <= (i_layer.stride == 2'd2) ? (rp << 1) : rp;
    lca_r.dpp    <= dpp_nxt;
    lca_r.drp    <= drp_nxt;
    lca_r.step   <= COORD_W'(i_layer.stride);
    lca_r.dil    <= COORD_W'(i_layer.dil);
    lca_r.neg_pt <= -COORD_W'(i_layer.pad_top);
    lca_r.neg_pl <= -COORD_W'(i_layer.pad_left);
    lca_r.padoff <= '0;  // formed in the second stage from its two products
    ptrp_r       <= ptrp_nxt;
    plpp_r       <= plpp_nxt;
  end

  always_ff @(posedge i_clk) begin
    lc_r        <= lca_r;
    lc_r.padoff <= ptrp_r + plpp_r;
  end

  always_comb begin
    if (lchg) begin
      settle_nxt = SETTLE_W'(SETTLE);
    end else if (settle_r != '0) begin
      settle_nxt = settle_r - 1'b1;
    end else begin
      settle_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkey_r   <= '0;
      settle_r <= SETTLE_W'(SETTLE);
    end else begin
      lkey_r   <= lkey;
      settle_r <= settle_nxt;
    end
  end

  // The layer constants match i_layer (no change for the last SETTLE cycles).
  logic lc_ok;

  always_comb begin
    o_lc  = lc_r;
    lc_ok = !lchg && (settle_r == '0);
  end

  // ---------------------------------------------------------------- position setup
  st_e                     state_r;
  st_e                     state_nxt;
  win_fill_t               fill_r;  // the fill command being set up
  logic                    fast_r;  // reuse rowbase / pixbase of the previous fill
  logic                    key_ok_r;  // o_ctx.rowbase / pixbase belong to last_key_r
  logic      [ FKEY_W-1:0] last_key_r;  // {in_base, oy0, ox0} of the last completed setup
  logic      [     AW-1:0] org_r;  // in_base - padoff: output pixel (0, 0) at tap (0, 0)
  logic                    fast;
  logic                    pop;
  logic                    mul_last;

  // multipliers (shifted right) and multiplicands (shifted left)
  logic      [  DIM_W-1:0] m_oy_r;
  logic      [  DIM_W-1:0] m_ox_r;
  logic      [  TAP_W-1:0] m_ky_r;
  logic      [  TAP_W-1:0] m_kx_r;
  logic      [     AW-1:0] a_srp_r;
  logic      [     AW-1:0] a_spp_r;
  logic      [     AW-1:0] a_drp_r;
  logic      [     AW-1:0] a_dpp_r;
  logic      [COORD_W-1:0] a_dil_r;
  // accumulators
  logic      [     AW-1:0] acc_row_r;
  logic      [     AW-1:0] acc_col_r;
  logic      [     AW-1:0] acc_ty_r;
  logic      [     AW-1:0] acc_tx_r;
  logic      [COORD_W-1:0] acc_dy_r;
  logic      [COORD_W-1:0] acc_dx_r;
  awin_ctx_t               ctx_r;
  logic                    fpois_r;  // the fill being set up is poisoned
  // Channel counts in window bytes: one byte per INT8 element, two per BF16 element.
  logic      [  REM_W-1:0] cp_by;
  logic      [  REM_W-1:0] inc_by;
  logic      [  REM_W-1:0] ci0_by;

  always_comb begin
    cp_by  = (i_layer.dtype == DT_BF16) ? {i_layer.cp, 1'b0} : REM_W'(i_layer.cp);
    inc_by = (i_layer.dtype == DT_BF16) ? {i_layer.in_c, 1'b0} : REM_W'(i_layer.in_c);
    ci0_by = (i_layer.dtype == DT_BF16) ? {fill_r.ci0, 1'b0} : REM_W'(fill_r.ci0);
  end

  always_comb begin
    fast = key_ok_r && (last_key_r == {i_head.in_base, i_head.oy0, i_head.ox0});
    pop = (state_r == ST_IDLE) && i_head_valid && lc_ok && !i_flush;
    mul_last = ((m_oy_r >> 1) == '0) && ((m_ox_r >> 1) == '0)
            && ((m_ky_r >> 1) == '0) && ((m_kx_r >> 1) == '0);
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:  if (pop) state_nxt = ST_MUL;
      ST_MUL:   if (mul_last) state_nxt = ST_SUM1;
      ST_SUM1:  state_nxt = ST_SUM2;
      ST_SUM2:  state_nxt = ST_READY;
      ST_READY: if (i_ctx_take) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
    if (i_flush) begin
      state_nxt = ST_IDLE;
    end
  end

  // Control state: the state, and whether the held row/pixel addresses can be reused.
  // The addresses are overwritten from ST_SUM1 on, so reuse is void from the pop of a
  // fill that does not reuse them until its ST_SUM2, and after any layer change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      key_ok_r   <= 1'b0;
      last_key_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_flush || lchg || (pop && !fast)) begin
        key_ok_r <= 1'b0;
      end else if (state_r == ST_SUM2) begin
        key_ok_r   <= 1'b1;
        last_key_r <= {fill_r.in_base, fill_r.oy0, fill_r.ox0};
      end
    end
  end

  // Multiply iterations: one bit of every multiplier per cycle, LSB first.
  always_ff @(posedge i_clk) begin
    if (pop) begin
      fill_r    <= i_head;
      fpois_r   <= i_head_poison;
      fast_r    <= fast;
      m_oy_r    <= fast ? '0 : i_head.oy0;
      m_ox_r    <= fast ? '0 : i_head.ox0;
      m_ky_r    <= i_head.ky0;
      m_kx_r    <= i_head.kx0;
      a_srp_r   <= lc_r.srp;
      a_spp_r   <= lc_r.spp;
      a_drp_r   <= lc_r.drp;
      a_dpp_r   <= lc_r.dpp;
      a_dil_r   <= lc_r.dil;
      acc_row_r <= '0;
      acc_col_r <= '0;
      acc_ty_r  <= '0;
      acc_tx_r  <= '0;
      acc_dy_r  <= '0;
      acc_dx_r  <= '0;
    end else if (state_r == ST_MUL) begin
      org_r     <= fill_r.in_base - lc_r.padoff;
      m_oy_r    <= m_oy_r >> 1;
      m_ox_r    <= m_ox_r >> 1;
      m_ky_r    <= m_ky_r >> 1;
      m_kx_r    <= m_kx_r >> 1;
      a_srp_r   <= a_srp_r << 1;
      a_spp_r   <= a_spp_r << 1;
      a_drp_r   <= a_drp_r << 1;
      a_dpp_r   <= a_dpp_r << 1;
      a_dil_r   <= a_dil_r << 1;
      acc_row_r <= acc_row_r + (m_oy_r[0] ? a_srp_r : '0);
      acc_col_r <= acc_col_r + (m_ox_r[0] ? a_spp_r : '0);
      acc_ty_r  <= acc_ty_r + (m_ky_r[0] ? a_drp_r : '0);
      acc_tx_r  <= acc_tx_r + (m_kx_r[0] ? a_dpp_r : '0);
      acc_dy_r  <= acc_dy_r + (m_ky_r[0] ? a_dil_r : '0);
      acc_dx_r  <= acc_dx_r + (m_kx_r[0] ? a_dil_r : '0);
    end
  end

  // Summing cycles: at most two adds in series per cycle.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM1) begin
      ctx_r.poison  <= fpois_r;
      ctx_r.buf_id  <= fill_r.buf_id;
      ctx_r.npix    <= fill_r.npix;
      ctx_r.ox      <= fill_r.ox0;
      ctx_r.iy      <= (COORD_W'(fill_r.oy0) << lc_r.s2) + lc_r.neg_pt;
      ctx_r.ix      <= (COORD_W'(fill_r.ox0) << lc_r.s2) + lc_r.neg_pl;
      ctx_r.ky0     <= fill_r.ky0;
      ctx_r.kx0     <= fill_r.kx0;
      ctx_r.dy0     <= acc_dy_r;
      ctx_r.dx0     <= acc_dx_r;
      ctx_r.tyoff0  <= acc_ty_r;
      ctx_r.tapoff0 <= acc_ty_r + acc_tx_r;
      ctx_r.rem_cp0 <= cp_by - ci0_by;
      ctx_r.rem_c0  <= inc_by - ci0_by;
      if (!fast_r) begin
        ctx_r.rowbase <= org_r + acc_row_r;
      end
    end
    if (state_r == ST_SUM2) begin
      ctx_r.tap0 <= ctx_r.tapoff0 + AW'(ci0_by);
      if (!fast_r) begin
        ctx_r.pixbase <= ctx_r.rowbase + acc_col_r;
      end
    end
  end

  always_comb begin
    o_head_pop  = pop;
    o_ctx_valid = (state_r == ST_READY);
    o_ctx       = ctx_r;
    o_busy      = (state_r != ST_IDLE);
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // The context is offered until taken, and only a held context is taken.
  a_take_needs_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_take |-> o_ctx_valid);
  a_ctx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_valid && !i_ctx_take && !i_flush |=> o_ctx_valid && $stable(
      o_ctx
  ));
  // The multiply loop ends within the width of the widest multiplier.
  a_mul_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_MUL) [*DIM_W] |=> (state_r != ST_MUL));
`endif

endmodule
