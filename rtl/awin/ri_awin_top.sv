// ri_awin_top: activation window. Two buffers of WIN_CH channels x NUM_LANES pixels; the
// im2col address generator fills the free buffer for a fill command (stride, dilation,
// padding, depthwise by K ordering) from the scratchpad window port and sets
// o_win_full. The select stage picks, for every slot, the window column i_sel_kcol of
// all lanes and registers it (AWIN_SEL_LAT = 1); a group marked job_last frees its buffer.
// Path of a fill: parity-protected command queue (FILL_Q entries, o_fill_ready) ->
// position setup (ri_awin_setup) -> run generator and request stage (ri_awin_walk, one
// scratchpad word per cycle) -> response alignment (ri_awin_wpipe, SPM_RD_LAT + 1) ->
// buffer write (ri_awin_buf). A fill starts only into a buffer that is neither full nor
// being filled; o_win_full[b] rises two cycles after the response of its last word.
// i_flush abandons all fills and frees both buffers. o_err reports a parity error of a
// popped fill command or read request: FIFO_CTRL (control field) or FIFO_DATA (data
// field, the entry's writes are poisoned). i_csr arms injection into FIFO IDs 6 and 7
// (ri_fifo_inj); o_inj_done pulses (registered) when a single shot was applied. Every
// fill is addressed from its own in_base (win_fill_t: the layer's or the band's base).
module ri_awin_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_awin_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S    = CFG.NUM_SLOTS,
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned KW   = kcol_w(CFG),
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_test_en,         // clock-gate test enable
    input  layer_t                            i_layer,
    // registers: error injection (INJ_FIFO, FIFO IDs 6 and 7)
    input  csr_t                              i_csr,
    output logic                              o_inj_done,        // single-shot injection applied
    // fill commands
    input  logic                              i_fill_valid,
    output logic                              o_fill_ready,
    input  win_fill_t                         i_fill,
    // scratchpad window port
    output logic                              o_spm_valid,
    input  logic                              i_spm_ready,
    output logic      [  WA-1:0]              o_spm_addr,
    input  logic                              i_spm_rsp_valid,
    input  logic      [  WB-1:0]              i_spm_rsp_data,
    input  logic      [NSUB-1:0]              i_spm_rsp_poison,
    // buffer status to the bitmap scheduler
    output logic      [     1:0]              o_win_full,
    // select stage
    input  logic                              i_sel_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // bank, entry, pg_last, bpos, qlast: for others
    input  grp_t                              i_sel_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [   S-1:0][KW-1:0]      i_sel_kcol,
    output logic                              o_act_valid,
    output logic      [   S-1:0][ L-1:0][7:0] o_act,
    output logic      [   S-1:0][ L-1:0]      o_act_poison,
    // control
    input  logic                              i_flush,
    output logic                              o_idle,
    output err_evt_t                          o_err
);

  localparam int unsigned WC = CFG.WIN_CH;
  localparam int unsigned WBY = WB / 8;
  localparam int unsigned OB = $clog2(WBY);
  localparam int unsigned JW = $clog2(WC + 1);
  localparam int unsigned PW = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned FILL_Q = 2;  // queued fill commands
  localparam int unsigned FILL_W = $bits(win_fill_t);
  localparam int unsigned FQ_CW = $clog2(FILL_Q + 1);
  localparam int unsigned PEND_W = 2;  // early releases per buffer

  // ---------------------------------------------------------------- parameter checks
  if (!cfg_check(CFG)) begin : g_bad_cfg
    $error("ri_awin_top: unsupported configuration");
  end
  if (L > (1 << NPIX_W) - 1) begin : g_bad_lanes
    $error("ri_awin_top: NUM_LANES exceeds the npix field of win_fill_t");
  end
  if (FIFO_ID_REQ != FIFO_ID_FILL + 5'd1) begin : g_bad_fifo_ids
    $error("ri_awin_top: the injection cell needs consecutive FIFO IDs");
  end
  if (AWIN_SEL_LAT != 1) begin : g_bad_sel_lat
    $error("ri_awin_top: the select stage is one register (AWIN_SEL_LAT = 1)");
  end

  // ---------------------------------------------------------------- error injection
  // An armed INJ_FIFO injection whose ID field (inj_fifo_id) names one of the window's
  // FIFOs flips the stored parity of the next push into it (FIFO 0 of the cell:
  // FID_AWIN_FILL, the fill command queue; FIFO 1: FID_AWIN_REQ, the read request queue):
  // the data field when the field bit (inj_fifo_ctrl) is 0, the control field when it is
  // 1. Both fields of an entry are written by one push, so each push drives both strobes.
  localparam int unsigned INJ_N = 2;
  localparam int unsigned INJ_FILL = 0;
  localparam int unsigned INJ_REQ = 1;

  logic             fill_push;  // a fill command enters the queue
  logic             rq_push;  // an operation enters the read request queue
  logic [INJ_N-1:0] inj_wr;
  logic [INJ_N-1:0] inj_flip_data;
  logic [INJ_N-1:0] inj_flip_ctrl;

  always_comb begin
    inj_wr           = '0;
    inj_wr[INJ_FILL] = fill_push;
    inj_wr[INJ_REQ]  = rq_push;
  end

  ri_fifo_inj #(
      .N   (INJ_N),
      .BASE(FIFO_ID_FILL)
  ) u_inj (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (inj_wr),
      .i_wr_ctrl  (inj_wr),
      .o_flip_data(inj_flip_data),
      .o_flip_ctrl(inj_flip_ctrl),
      .o_inj_done (o_inj_done)
  );

  // ---------------------------------------------------------------- fill command queue
  // Entry = {fill command, control-field parity, data-field parity}. Control field: the
  // buffer and the pixel count (the barrier and the walk bounds); data field: the first
  // pixel and the first K element (which activations are read).
  localparam int unsigned FQ_W = FILL_W + 2;
  localparam int unsigned FCTL_W = 1 + NPIX_W;
  localparam int unsigned FDAT_W = FILL_W - FCTL_W;

  logic                  fq_valid;
  logic                  fq_pop;
  logic      [ FQ_W-1:0] fq_in;
  logic      [ FQ_W-1:0] fq_data;
  win_fill_t             fq_head;
  logic                  fq_cpar;
  logic                  fq_dpar;
  logic                  fq_cerr;
  logic                  fq_derr;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed: ready/valid suffice
  logic      [FQ_CW-1:0] fq_count;
  logic                  fq_fifo_par;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // each function takes the fields of its parity
  function automatic logic [FCTL_W-1:0] fill_ctl(input win_fill_t f);
    return {f.buf_id, f.npix};
  endfunction
  function automatic logic [FDAT_W-1:0] fill_dat(input win_fill_t f);
    return {f.in_base, f.oy0, f.ox0, f.ky0, f.kx0, f.ci0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    fill_push = i_fill_valid && o_fill_ready && !i_flush;
    fq_in = {
      i_fill,
      (^fill_ctl(i_fill)) ^ inj_flip_ctrl[INJ_FILL],
      (^fill_dat(i_fill)) ^ inj_flip_data[INJ_FILL]
    };
  end

  ri_fifo #(
      .WIDTH (FQ_W),
      .DEPTH (FILL_Q),
      .PARITY(1'b0)
  ) u_fill_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_fill_valid),
      .o_push_ready(o_fill_ready),
      .i_push_data (fq_in),
      .o_pop_valid (fq_valid),
      .i_pop_ready (fq_pop),
      .o_pop_data  (fq_data),
      .o_count     (fq_count),
      .o_parity_err(fq_fifo_par)
  );

  always_comb begin
    {fq_head, fq_cpar, fq_dpar} = fq_data;
    fq_cerr                     = (^fill_ctl(fq_head)) != fq_cpar;
    fq_derr                     = (^fill_dat(fq_head)) != fq_dpar;
  end

  // ---------------------------------------------------------------- position setup
  logic      ctx_valid;
  logic      ctx_take;
  awin_ctx_t ctx;
  awin_lc_t  lc;
  logic      setup_busy;

  ri_awin_setup u_setup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_layer      (i_layer),
      .i_head_valid (fq_valid),
      .o_head_pop   (fq_pop),
      .i_head       (fq_head),
      .i_head_poison(fq_derr),
      .o_ctx_valid  (ctx_valid),
      .i_ctx_take   (ctx_take),
      .o_ctx        (ctx),
      .o_lc         (lc),
      .o_busy       (setup_busy)
  );

  // ---------------------------------------------------------------- run generator
  logic [   1:0] buf_free;
  logic          fill_start;
  logic          op_valid;
  logic          op_rd;
  logic          op_buf;
  logic [PW-1:0] op_pix;
  logic [JW-1:0] op_jlo;
  logic [JW-1:0] op_jmem;
  logic [JW-1:0] op_jhi;
  logic [OB-1:0] op_rot;
  logic          op_oob;
  logic          op_last;
  logic          op_poison;
  logic          walk_busy;
  logic          rq_perr_data;
  logic          rq_perr_ctrl;

  ri_awin_walk #(
      .CFG(CFG)
  ) u_walk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_layer    (i_layer),
      .i_lc       (lc),
      .i_ctx_valid(ctx_valid),
      .o_ctx_take (ctx_take),
      .i_ctx      (ctx),
      .i_buf_free (buf_free),
      .o_start    (fill_start),
      .o_spm_valid(o_spm_valid),
      .i_spm_ready(i_spm_ready),
      .o_spm_addr (o_spm_addr),
      .o_op_valid (op_valid),
      .o_op_rd    (op_rd),
      .o_op_buf   (op_buf),
      .o_op_pix   (op_pix),
      .o_op_jlo   (op_jlo),
      .o_op_jmem  (op_jmem),
      .o_op_jhi   (op_jhi),
      .o_op_rot   (op_rot),
      .o_op_oob   (op_oob),
      .o_op_last  (op_last),
      .o_op_poison(op_poison),
      .o_busy     (walk_busy),
      .o_rq_push  (rq_push),
      .i_flip_data(inj_flip_data[INJ_REQ]),
      .i_flip_ctrl(inj_flip_ctrl[INJ_REQ]),
      .o_perr_data(rq_perr_data),
      .o_perr_ctrl(rq_perr_ctrl)
  );

  // ---------------------------------------------------------------- response alignment
  logic               wr_valid;
  logic               wr_buf;
  logic [PW-1:0]      wr_pix;
  logic [WC-1:0]      wr_we;
  logic [WC-1:0][7:0] wr_data;
  logic [WC-1:0]      wr_poison;
  logic               wr_last;
  logic               wpipe_busy;

  ri_awin_wpipe #(
      .CFG(CFG)
  ) u_wpipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_pad       (i_layer.pad_value),
      .i_bf16      (i_layer.dtype == DT_BF16),
      .i_op_valid  (op_valid),
      .i_op_rd     (op_rd),
      .i_op_buf    (op_buf),
      .i_op_pix    (op_pix),
      .i_op_jlo    (op_jlo),
      .i_op_jmem   (op_jmem),
      .i_op_jhi    (op_jhi),
      .i_op_rot    (op_rot),
      .i_op_oob    (op_oob),
      .i_op_last   (op_last),
      .i_op_poison (op_poison),
      .i_rsp_valid (i_spm_rsp_valid),
      .i_rsp_data  (i_spm_rsp_data),
      .i_rsp_poison(i_spm_rsp_poison),
      .o_wr_valid  (wr_valid),
      .o_wr_buf    (wr_buf),
      .o_wr_pix    (wr_pix),
      .o_wr_we     (wr_we),
      .o_wr_data   (wr_data),
      .o_wr_poison (wr_poison),
      .o_wr_last   (wr_last),
      .o_busy      (wpipe_busy)
  );

  // ---------------------------------------------------------------- buffers and select
  // Marker groups carry no valid slot: the select registers keep their value.
  logic sel_load;

  always_comb begin
    sel_load = i_sel_valid && !i_sel_grp.marker;
  end

  ri_awin_buf #(
      .CFG(CFG)
  ) u_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_en   (i_test_en),
      .i_wr_valid  (wr_valid),
      .i_wr_buf    (wr_buf),
      .i_wr_pix    (wr_pix),
      .i_wr_we     (wr_we),
      .i_wr_data   (wr_data),
      .i_wr_poison (wr_poison),
      .i_sel_valid (i_sel_valid),
      .i_sel_load  (sel_load),
      .i_sel_buf   (i_sel_grp.buf_id),
      .i_sel_bf16  (i_sel_grp.dtype == DT_BF16),
      .i_sel_fp8   (i_sel_grp.fp8),
      .i_sel_kcol  (i_sel_kcol),
      .o_act_valid (o_act_valid),
      .o_act       (o_act),
      .o_act_poison(o_act_poison)
  );

  // ---------------------------------------------------------------- buffer barrier
  // busy_r[b]: a fill of b has started and its last write is not done. full_r[b]: the
  // fill is complete and the job_last group of b has not passed the select stage. A
  // job_last group of a buffer that is not yet full (a marker group issued ahead of the
  // fill) is counted in pend_r[b] and frees the buffer as soon as that fill completes.
  logic [1:0]             full_r;
  logic [1:0]             busy_r;
  logic [1:0][PEND_W-1:0] pend_r;
  logic [1:0]             full_nxt;
  logic [1:0]             busy_nxt;
  logic [1:0][PEND_W-1:0] pend_nxt;
  logic [1:0]             fill_done;
  logic [1:0]             release_req;
  logic [1:0]             release_hit;
  logic [1:0]             release_early;
  logic [1:0]             consumed;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fill_done[b]     = wr_valid && wr_last && (wr_buf == b[0]);
      release_req[b]   = i_sel_valid && i_sel_grp.job_last && (i_sel_grp.buf_id == b[0]);
      release_hit[b]   = release_req[b] && full_r[b];
      release_early[b] = release_req[b] && !full_r[b];
      consumed[b]      = fill_done[b] && ((pend_r[b] != '0) || release_early[b]);
      buf_free[b]      = !full_r[b] && !busy_r[b];
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      full_nxt[b] = (full_r[b] && !release_hit[b]) || (fill_done[b] && !consumed[b]);
      busy_nxt[b] = (busy_r[b] && !fill_done[b]) || (fill_start && (ctx.buf_id == b[0]));
      pend_nxt[b] = pend_r[b] + PEND_W'(release_early[b]) - PEND_W'(consumed[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_r <= '0;
      busy_r <= '0;
      pend_r <= '0;
    end else begin
      full_r <= full_nxt;
      busy_r <= busy_nxt;
      pend_r <= pend_nxt;
    end
  end

  // ---------------------------------------------------------------- status and errors
  // A control-field error (fill command or read request) cannot be trusted: FIFO_CTRL,
  // the command processor aborts the command (the walk stays bounded whatever the
  // corrupted fields hold). A data-field error poisons what the entry writes: FIFO_DATA,
  // the command continues unless the policy aborts it. Both in one cycle: FIFO_CTRL only.
  err_evt_t err_r;
  logic     perr_ctrl;
  logic     perr_data;

  always_comb begin
    perr_ctrl = (fq_pop && fq_cerr) || rq_perr_ctrl;
    perr_data = (fq_pop && fq_derr) || rq_perr_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= fifo_par_report(perr_ctrl, perr_data, SRC_AWIN);
    end
  end

  always_comb begin
    o_win_full = full_r;
    o_idle     = !fq_valid && !setup_busy && !walk_busy && !wpipe_busy;
    o_err      = err_r;
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // Reads accepted by the scratchpad, independent of flushes, for response alignment.
  logic [SPM_RD_LAT-1:0] rd_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_acc_r <= '0;
    end else begin
      rd_acc_r <= {rd_acc_r[SPM_RD_LAT-2:0], o_spm_valid && i_spm_ready};
    end
  end

  a_rsp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_spm_rsp_valid == rd_acc_r[SPM_RD_LAT-1]);
  // A fill starts only into a free buffer; a buffer is written only while being filled.
  a_fill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_start |-> !full_r[ctx.buf_id] && !busy_r[ctx.buf_id]);
  a_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid |-> busy_r[wr_buf] && !full_r[wr_buf]);
  // Full flags consistent: full and being filled exclude each other, a release never
  // meets the completion of the same buffer's fill while it is full.
  for (genvar b = 0; b < 2; b++) begin : g_chk_buf
    a_full_xor_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(full_r[b] && busy_r[b]));
    a_done_not_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_done[b] |-> !full_r[b]);
    a_pend_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(release_early[b] && !consumed[b] && (pend_r[b] == '1)));
  end
  // Select only from a full buffer.
  a_sel_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sel_valid && !i_sel_grp.marker |-> o_win_full[i_sel_grp.buf_id]);
  // Fill command fields within range at the queue input.
  a_fill_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> (i_fill.npix != '0) && (NPIX_W'(i_fill.npix) <= NPIX_W'(L)));
  // A flush is the only withdrawal of an offered fill, also in the cycle after the offer.
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid && !o_fill_ready && !i_flush |=> i_flush || (i_fill_valid && $stable(
      i_fill
  )));
  // The layer does not change while a fill is queued or in progress.
  a_layer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle && !i_flush |=> $stable(
      i_layer
  ) || i_flush);
`endif

endmodule
