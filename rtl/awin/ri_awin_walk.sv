// ri_awin_walk: im2col run generator, word splitter and scratchpad request queue.
// The run generator walks a fill context pixel by pixel (raster order, wrap at out_w)
// and, per pixel, tap by tap from (ky0, kx0, ci0): one channel run per cycle, a run being
// the K positions [j, j_end) of one (pixel, tap), of which [j, j_real) come from memory
// (in bounds and ci < in_c), the rest are padding (out of bounds) or zero (ci >= in_c).
// All address and coordinate arithmetic is incremental: one add of a pitch, stride or
// dilation step and a compare per field. The word splitter cuts the memory part of the
// held run into scratchpad words, one write operation per cycle into a registered
// operation stage; a run without memory part is one operation without a read. A 2-entry
// request queue (parity protected) decouples the walk from i_spm_ready: its head register
// issues the read (o_spm_valid/o_spm_addr straight from it, i_spm_ready) and leaves
// (o_op_*) in the accept cycle; operations without a read leave without a handshake.
// Throughput one operation per cycle; runs and fills follow each other without idle
// cycles. Latency: fill start to first request 3.
module ri_awin_walk
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_awin_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned WC = CFG.WIN_CH,
    localparam int unsigned WBY = CFG.WORD_BITS / 8,
    localparam int unsigned OB = $clog2(WBY),
    localparam int unsigned JW = $clog2(WC + 1),
    localparam int unsigned PW = (L > 1) ? $clog2(L) : 1,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    /* verilator lint_off UNUSEDSIGNAL */  // uses the shape fields only
    input  layer_t             i_layer,
    input  awin_lc_t           i_lc,         // uses the walk steps only
    /* verilator lint_on UNUSEDSIGNAL */
    // fill context from the position setup
    input  logic               i_ctx_valid,
    output logic               o_ctx_take,
    input  awin_ctx_t          i_ctx,
    input  logic      [   1:0] i_buf_free,   // buffer neither full nor being filled
    output logic               o_start,      // a fill starts (into i_ctx.buf_id)
    // scratchpad window port, request side
    output logic               o_spm_valid,
    input  logic               i_spm_ready,
    output logic      [WA-1:0] o_spm_addr,
    // write operation leaving the request stage
    output logic               o_op_valid,
    output logic               o_op_rd,      // a read was issued for it
    output logic               o_op_buf,
    output logic      [PW-1:0] o_op_pix,
    output logic      [JW-1:0] o_op_jlo,     // write positions [jlo, jhi)
    output logic      [JW-1:0] o_op_jmem,    // positions [jlo, jmem) take memory bytes
    output logic      [JW-1:0] o_op_jhi,
    output logic      [OB-1:0] o_op_rot,     // position j takes word byte (j + rot) mod WBY
    output logic               o_op_oob,     // non-memory positions take the pad value
    output logic               o_op_last,    // last operation of the fill
    output logic               o_op_poison,  // poison every position it writes
    output logic               o_busy,
    // request queue parity (FIFO ID 7): injection at the next push, errors at the pop
    output logic               o_rq_push,    // an operation enters the queue this cycle
    input  logic               i_flip_data,  // store it with its data-field parity flipped
    input  logic               i_flip_ctrl,  // store it with its control-field parity flipped
    output logic               o_perr_data,  // popped entry failed its data-field check
    output logic               o_perr_ctrl   // popped entry failed its control-field check
);

  localparam int unsigned AW = SPM_AW;
  localparam int unsigned JT_W = REM_W + 1;

  // ---------------------------------------------------------------- parameter checks
  if (WC % WBY != 0) begin : g_bad_word
    $error("ri_awin_walk: WIN_CH must be a multiple of the scratchpad word bytes");
  end
  if (WA + OB > AW) begin : g_bad_aw
    $error("ri_awin_walk: scratchpad word address wider than the byte address");
  end

  // ---------------------------------------------------------------- generator state
  logic               g_active_r;
  // start values of the fill, reloaded into the tap state at every pixel
  logic               f_buf_r;
  logic               f_pois_r;
  logic [ NPIX_W-1:0] f_npix_r;
  logic [  TAP_W-1:0] f_ky0_r;
  logic [  TAP_W-1:0] f_kx0_r;
  logic [COORD_W-1:0] f_dy0_r;
  logic [COORD_W-1:0] f_dx0_r;
  logic [     AW-1:0] f_tyoff0_r;
  logic [     AW-1:0] f_tapoff0_r;
  logic [     AW-1:0] f_tap0_r;
  logic [  REM_W-1:0] f_rem_cp0_r;
  logic [  REM_W-1:0] f_rem_c0_r;
  logic [     PW-1:0] g_pix_r;
  logic [  DIM_W-1:0] g_ox_r;
  logic [COORD_W-1:0] g_iy_r;
  logic [COORD_W-1:0] g_ix_r;
  logic [     AW-1:0] g_rowbase_r;
  logic [     AW-1:0] g_pixbase_r;
  logic               g_first_r;  // first tap of the pixel (channel ci0)
  logic [  TAP_W-1:0] g_ky_r;
  logic [  TAP_W-1:0] g_kx_r;
  logic [COORD_W-1:0] g_dy_r;
  logic [COORD_W-1:0] g_dx_r;
  logic [     AW-1:0] g_tyoff_r;
  logic [     AW-1:0] g_tapoff_r;
  logic [     JW-1:0] g_j_r;

  // ---------------------------------------------------------------- run of this cycle
  logic [COORD_W-1:0] iy;
  logic [COORD_W-1:0] ix;
  logic               inb;
  logic [     AW-1:0] run_addr;
  logic [  REM_W-1:0] rcp;
  logic [  REM_W-1:0] rc;
  logic [   JT_W-1:0] jt;
  logic [   JT_W-1:0] jr;
  logic [     JW-1:0] run_jend;
  logic [     JW-1:0] run_jreal;
  logic               win_end;
  logic               last_tap;
  logic               pix_done;
  logic               fill_done;
  logic               kx_wrap;
  logic               ox_wrap;

  // Channels of a tap in window bytes: one byte per INT8 element, two per BF16 element.
  logic [  REM_W-1:0] cp_by;
  logic [  REM_W-1:0] inc_by;

  always_comb begin
    cp_by  = (i_layer.dtype == DT_BF16) ? {i_layer.cp, 1'b0} : REM_W'(i_layer.cp);
    inc_by = (i_layer.dtype == DT_BF16) ? {i_layer.in_c, 1'b0} : REM_W'(i_layer.in_c);
  end

  always_comb begin
    iy = g_iy_r + g_dy_r;
    ix = g_ix_r + g_dx_r;
    inb      = !iy[COORD_W-1] && (iy < COORD_W'(i_layer.in_h))
            && !ix[COORD_W-1] && (ix < COORD_W'(i_layer.in_w));
    run_addr = g_pixbase_r + (g_first_r ? f_tap0_r : g_tapoff_r);
    rcp = g_first_r ? f_rem_cp0_r : cp_by;
    rc = g_first_r ? f_rem_c0_r : inc_by;
  end

  // Run end: the end of the tap's channels, cut at the end of the window.
  always_comb begin
    jt      = JT_W'(g_j_r) + JT_W'($signed(rcp));
    win_end = !jt[JT_W-1] && (jt >= JT_W'(WC));
    if (rcp[REM_W-1] || (rcp == '0)) begin
      run_jend = g_j_r;
    end else if (win_end) begin
      run_jend = JW'(WC);
    end else begin
      run_jend = jt[JW-1:0];
    end
  end

  // Memory part: channels below in_c of an in-bounds tap.
  always_comb begin
    jr = JT_W'(g_j_r) + JT_W'($signed(rc));
    if (!inb || rc[REM_W-1] || (rc == '0)) begin
      run_jreal = g_j_r;
    end else if (jr >= JT_W'(run_jend)) begin
      run_jreal = run_jend;
    end else begin
      run_jreal = jr[JW-1:0];
    end
  end

  always_comb begin
    kx_wrap   = (DIM_W'(g_kx_r) + 1'b1 >= DIM_W'(i_layer.kw));
    last_tap  = kx_wrap && (DIM_W'(g_ky_r) + 1'b1 >= DIM_W'(i_layer.kh));
    pix_done  = win_end || last_tap;
    fill_done = pix_done && ((NPIX_W'(g_pix_r) + 1'b1 >= f_npix_r) || (g_pix_r == PW'(L - 1)));
    ox_wrap   = (g_ox_r + 1'b1 >= i_layer.out_w);
  end

  // ---------------------------------------------------------------- run register / splitter
  logic          r_valid_r;
  logic [AW-1:0] r_addr_r;
  logic [JW-1:0] r_jc_r;
  logic [JW-1:0] r_jreal_r;
  logic [JW-1:0] r_jend_r;
  logic          r_oob_r;
  logic [PW-1:0] r_pix_r;
  logic          r_buf_r;
  logic          r_pois_r;
  logic          r_last_r;

  logic [OB-1:0] off;
  logic [  OB:0] wb;
  logic [  JW:0] jw;
  logic          has_real;
  logic          last_chunk;

  always_comb begin
    off        = r_addr_r[OB-1:0];
    wb         = (OB + 1)'(WBY) - (OB + 1)'(off);
    jw         = (JW + 1)'(r_jc_r) + (JW + 1)'(wb);
    has_real   = (r_jc_r < r_jreal_r);
    last_chunk = !has_real || (jw >= (JW + 1)'(r_jreal_r));
  end

  // ---------------------------------------------------------------- operation register
  logic          op_valid_r;
  logic          op_rd_r;
  logic [WA-1:0] op_word_r;
  logic          op_buf_r;
  logic [PW-1:0] op_pix_r;
  logic [JW-1:0] op_jlo_r;
  logic [JW-1:0] op_jmem_r;
  logic [JW-1:0] op_jhi_r;
  logic [OB-1:0] op_rot_r;
  logic          op_oob_r;
  logic          op_pois_r;
  logic          op_last_r;

  logic          op_adv;  // the operation register takes a new operation
  logic          rq_push_ready;
  logic          r_adv;  // the run register takes a new run
  logic          gen_fire;  // the generator emits its run
  logic          start;

  always_comb begin
    op_adv = !op_valid_r || rq_push_ready;
    r_adv = op_adv && (!r_valid_r || last_chunk);
    gen_fire = r_adv && g_active_r;
    start    = i_ctx_valid && i_buf_free[i_ctx.buf_id] && !i_flush
            && (!g_active_r || (gen_fire && fill_done));
  end

  // Generator control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_active_r <= 1'b0;
    end else if (i_flush) begin
      g_active_r <= 1'b0;
    end else if (start) begin
      g_active_r <= 1'b1;
    end else if (gen_fire && fill_done) begin
      g_active_r <= 1'b0;
    end
  end

  // Generator datapath: per-tap and per-pixel steps, reload at the start of a fill.
  always_ff @(posedge i_clk) begin
    if (start) begin
      f_buf_r     <= i_ctx.buf_id;
      f_pois_r    <= i_ctx.poison;
      f_npix_r    <= i_ctx.npix;
      f_ky0_r     <= i_ctx.ky0;
      f_kx0_r     <= i_ctx.kx0;
      f_dy0_r     <= i_ctx.dy0;
      f_dx0_r     <= i_ctx.dx0;
      f_tyoff0_r  <= i_ctx.tyoff0;
      f_tapoff0_r <= i_ctx.tapoff0;
      f_tap0_r    <= i_ctx.tap0;
      f_rem_cp0_r <= i_ctx.rem_cp0;
      f_rem_c0_r  <= i_ctx.rem_c0;
      g_pix_r     <= '0;
      g_ox_r      <= i_ctx.ox;
      g_iy_r      <= i_ctx.iy;
      g_ix_r      <= i_ctx.ix;
      g_rowbase_r <= i_ctx.rowbase;
      g_pixbase_r <= i_ctx.pixbase;
      g_first_r   <= 1'b1;
      g_ky_r      <= i_ctx.ky0;
      g_kx_r      <= i_ctx.kx0;
      g_dy_r      <= i_ctx.dy0;
      g_dx_r      <= i_ctx.dx0;
      g_tyoff_r   <= i_ctx.tyoff0;
      g_tapoff_r  <= i_ctx.tapoff0;
      g_j_r       <= '0;
    end else if (gen_fire && !pix_done) begin
      // next tap of the same pixel
      g_first_r <= 1'b0;
      g_j_r     <= run_jend;
      if (kx_wrap) begin
        g_kx_r     <= '0;
        g_ky_r     <= g_ky_r + 1'b1;
        g_dx_r     <= '0;
        g_dy_r     <= g_dy_r + i_lc.dil;
        g_tyoff_r  <= g_tyoff_r + i_lc.drp;
        g_tapoff_r <= g_tyoff_r + i_lc.drp;
      end else begin
        g_kx_r     <= g_kx_r + 1'b1;
        g_dx_r     <= g_dx_r + i_lc.dil;
        g_tapoff_r <= g_tapoff_r + i_lc.dpp;
      end
    end else if (gen_fire && !fill_done) begin
      // next pixel: restart the tap walk of the slice
      g_pix_r    <= g_pix_r + 1'b1;
      g_first_r  <= 1'b1;
      g_j_r      <= '0;
      g_ky_r     <= f_ky0_r;
      g_kx_r     <= f_kx0_r;
      g_dy_r     <= f_dy0_r;
      g_dx_r     <= f_dx0_r;
      g_tyoff_r  <= f_tyoff0_r;
      g_tapoff_r <= f_tapoff0_r;
      if (ox_wrap) begin
        g_ox_r      <= '0;
        g_ix_r      <= i_lc.neg_pl;
        g_iy_r      <= g_iy_r + i_lc.step;
        g_rowbase_r <= g_rowbase_r + i_lc.srp;
        g_pixbase_r <= g_rowbase_r + i_lc.srp;
      end else begin
        g_ox_r      <= g_ox_r + 1'b1;
        g_ix_r      <= g_ix_r + i_lc.step;
        g_pixbase_r <= g_pixbase_r + i_lc.spp;
      end
    end
  end

  // Run register control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (i_flush) begin
      r_valid_r <= 1'b0;
    end else if (r_adv) begin
      r_valid_r <= g_active_r;
    end
  end

  // Run register datapath: load a run, or step to the next word of the held run.
  always_ff @(posedge i_clk) begin
    if (gen_fire) begin
      r_addr_r  <= run_addr;
      r_jc_r    <= g_j_r;
      r_jreal_r <= run_jreal;
      r_jend_r  <= run_jend;
      r_oob_r   <= !inb;
      r_pix_r   <= g_pix_r;
      r_buf_r   <= f_buf_r;
      r_pois_r  <= f_pois_r;
      r_last_r  <= fill_done;
    end else if (op_adv && r_valid_r && !last_chunk) begin
      r_addr_r <= {r_addr_r[AW-1:OB] + 1'b1, OB'(0)};
      r_jc_r   <= jw[JW-1:0];
    end
  end

  // Operation register control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_rd_r    <= 1'b0;
    end else if (i_flush) begin
      op_valid_r <= 1'b0;
      op_rd_r    <= 1'b0;
    end else if (op_adv) begin
      op_valid_r <= r_valid_r;
      op_rd_r    <= r_valid_r && has_real;
    end
  end

  // Operation register datapath: one word of the held run.
  always_ff @(posedge i_clk) begin
    if (op_adv && r_valid_r) begin
      op_word_r <= r_addr_r[OB+:WA];
      op_buf_r  <= r_buf_r;
      op_pix_r  <= r_pix_r;
      op_jlo_r  <= r_jc_r;
      op_jmem_r <= !has_real ? r_jc_r : (last_chunk ? r_jreal_r : jw[JW-1:0]);
      op_jhi_r  <= last_chunk ? r_jend_r : jw[JW-1:0];
      op_rot_r  <= off - r_jc_r[OB-1:0];
      op_oob_r  <= r_oob_r;
      op_pois_r <= r_pois_r;
      op_last_r <= r_last_r && last_chunk;
    end
  end

  // ---------------------------------------------------------------- request queue
  // Entry = {control field, data field, their two even-parity bits}. The control field
  // says where and when the operation writes (read issued, buffer, pixel, write range,
  // last of the fill); the data field what it writes (word address, memory range,
  // rotation, pad or zero, fill poison). A data error poisons the written positions; a
  // control error is reported (FIFO_CTRL) and the command aborts.
  localparam int unsigned RQ_CTL_W = 1 + 1 + PW + 2 * JW + 1;
  localparam int unsigned RQ_DAT_W = WA + JW + OB + 1 + 1;
  localparam int unsigned RQ_W = RQ_CTL_W + RQ_DAT_W + 2;

  logic [    RQ_W-1:0] rq_in;
  logic [    RQ_W-1:0] rq_out;
  logic                rq_head_v_r;  // head entry held (it drives the request)
  logic [    RQ_W-1:0] rq_head_r;
  logic                rq_tail_v_r;  // second entry held behind the head
  logic [    RQ_W-1:0] rq_tail_r;
  logic                rq_head_ld;  // the head register loads this cycle
  logic [RQ_CTL_W-1:0] rq_in_ctl;
  logic [RQ_DAT_W-1:0] rq_in_dat;
  logic [RQ_CTL_W-1:0] rq_out_ctl;
  logic [RQ_DAT_W-1:0] rq_out_dat;
  logic                rq_out_cpar;
  logic                rq_out_dpar;
  logic                rq_valid;
  logic                rq_pop;
  logic                rq_push;
  logic                rq_rd;
  logic                rq_pois;
  logic [      WA-1:0] rq_word;

  always_comb begin
    rq_push = op_valid_r && rq_push_ready;
    rq_in_ctl = {op_rd_r, op_buf_r, op_pix_r, op_jlo_r, op_jhi_r, op_last_r};
    rq_in_dat = {op_word_r, op_jmem_r, op_rot_r, op_oob_r, op_pois_r};
    rq_in = {rq_in_ctl, rq_in_dat, (^rq_in_ctl) ^ i_flip_ctrl, (^rq_in_dat) ^ i_flip_data};
    {rq_out_ctl, rq_out_dat, rq_out_cpar, rq_out_dpar} = rq_out;
    {rq_rd, o_op_buf, o_op_pix, o_op_jlo, o_op_jhi, o_op_last} = rq_out_ctl;
    {rq_word, o_op_jmem, o_op_rot, o_op_oob, rq_pois} = rq_out_dat;
    rq_pop = rq_valid && (!rq_rd || i_spm_ready);
  end

  // Two entries with a fixed head register: the request (valid, word address) leaves
  // the head register directly, and the accept (i_spm_ready) only selects what the head
  // loads next (the tail entry, else the new operation), so neither the request nor the
  // logic behind the ready has more than a 2:1 select and a register enable. Same
  // behaviour as a 2-entry first-word fall-through FIFO: push_ready while the tail is
  // free (a register), one push and one pop per cycle at full rate.
  assign rq_push_ready = !rq_tail_v_r;
  assign rq_head_ld    = !rq_head_v_r || rq_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rq_head_v_r <= 1'b0;
      rq_tail_v_r <= 1'b0;
    end else begin
      if (rq_head_ld) begin
        rq_head_v_r <= rq_tail_v_r || rq_push;
        rq_tail_v_r <= rq_tail_v_r && rq_push;
      end else begin
        rq_tail_v_r <= rq_tail_v_r || rq_push;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_head_ld && (rq_tail_v_r || rq_push)) begin
      rq_head_r <= rq_tail_v_r ? rq_tail_r : rq_in;
    end
    if (rq_push && (rq_tail_v_r || !rq_head_ld)) begin
      rq_tail_r <= rq_in;
    end
  end

  assign rq_valid = rq_head_v_r;
  assign rq_out   = rq_head_r;

  always_comb begin
    o_rq_push   = rq_push && !i_flush;
    o_perr_ctrl = rq_pop && !i_flush && ((^rq_out_ctl) != rq_out_cpar);
    o_perr_data = rq_pop && !i_flush && ((^rq_out_dat) != rq_out_dpar);
    o_op_poison = rq_pois || ((^rq_out_dat) != rq_out_dpar);
  end

  always_comb begin
    o_ctx_take  = start;
    o_start     = start;
    o_spm_valid = rq_valid && rq_rd;
    o_spm_addr  = rq_word;
    o_op_valid  = rq_pop && !i_flush;
    o_op_rd     = rq_rd;
    o_busy      = g_active_r || r_valid_r || op_valid_r || rq_valid;
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // A read request holds its address until accepted (a flush withdraws it).
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spm_valid && !i_spm_ready && !i_flush |=> o_spm_valid && $stable(
      o_spm_addr
  ));
  // Write ranges are ordered and within the window.
  a_op_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> (o_op_jlo <= o_op_jmem) && (o_op_jmem <= o_op_jhi)
                   && (o_op_jhi <= JW'(WC)));
  // A read covers at most one word: no more memory bytes than the word holds past off.
  a_op_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && o_op_rd |-> ((JW+1)'(o_op_jmem) - (JW+1)'(o_op_jlo) <= (JW+1)'(WBY)));
  // A fill only starts from a context that is offered.
  a_start_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> i_ctx_valid && i_buf_free[i_ctx.buf_id]);
`endif

endmodule
