// ri_cp_nest: compute loop nest. Takes the command's bands (cp_band_t, valid/ready) and,
// for each band, pass q (E block rows, E/2 with INT4 weights), pixel group g (L pixels of
// the band in raster order) and K-slice s (layer.ks_cols tile columns) pushes a window
// fill and a weight job (slice fields from ri_cp_nest_slice: depthwise range, INT4 group
// end and index), and after the last slice of a group a post-processor job; fills carry
// the band's input base, post-processor jobs its output base. A pool command has no
// slices: one post-processor job with pool set per (pass of 4*E channels, group).
// Positions are incremental: the next group's (oy0, ox0) and the next slice's (ky0, kx0,
// ci0) are normalized by repeated subtraction, one step per cycle, no divide. The next
// band is taken as soon as the previous band's jobs are pushed. Window buffer and bank
// alternate globally. The job queues, their parity and injection (FIFO IDs 0..2), the
// bank barrier and the hold of a later command's post-processor jobs are in
// ri_cp_nest_jobq. o_band_done pulses once per band, in band order, one cycle after the
// done pulse of the band's last post-processor job. Rate: one slice per 3 cycles plus
// the normalization steps; a band costs one cycle. Command overlap: o_front_done once
// every fill and weight job is handed out; a start with i_cont then takes the next
// command's bands while the previous command's jobs finish (counts, marks and the bank
// barrier run on). o_last_pass: the last pass of the last band runs (no further base
// table for the decoder). i_flush empties everything at once; i_halt freezes the nest.
module ri_cp_nest
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    // command
    input  logic      i_start,         // one-cycle pulse: run the bands of i_layer
    input  logic      i_cont,          // with i_start: the previous command's jobs still run
    /* verilator lint_off UNUSEDSIGNAL */  // the nest uses the shape fields only
    input  layer_t    i_layer,         // stable from i_start until idle or i_flush
    /* verilator lint_on UNUSEDSIGNAL */
    // bands of the command (the last one has last set)
    input  logic      i_band_valid,
    output logic      o_band_ready,
    input  cp_band_t  i_band,
    output logic      o_band_done,     // one-cycle pulse: every job of the oldest band done
    input  logic      i_flush,         // abort: drop all state and queued jobs
    input  logic      i_halt,          // fatal: push nothing new
    /* verilator lint_off UNUSEDSIGNAL */  // only the injection fields are used
    input  csr_t      i_csr,           // INJ_FIFO error injection
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_inj_done,      // single-shot injection applied (pulse)
    output logic      o_busy,
    output logic      o_par_err,       // a job FIFO head failed its parity check (pulse)
    output logic      o_par_err_back,  // ... a post-processor job of the previous command
    // command overlap
    output logic      o_front_done,    // every fill and weight job handed out, jobs pending
    output logic      o_last_pass,     // the command's last pass runs: no new base table
    input  logic      i_vjob_hold,     // hand out the previous command's jobs only
    // window fills
    output logic      o_fill_valid,
    input  logic      i_fill_ready,
    output win_fill_t o_fill,
    // weight jobs
    output logic      o_wjob_valid,
    input  logic      i_wjob_ready,
    output wsd_job_t  o_wjob,
    // post-processor jobs
    output logic      o_vjob_valid,
    input  logic      i_vjob_ready,
    output vpp_job_t  o_vjob,
    input  logic      i_vpp_done
);

  localparam int unsigned L = CFG.NUM_LANES;
  localparam int unsigned E = acc_entries(CFG);
  localparam int unsigned KS = kslice_cols(CFG);
  localparam int unsigned CW = $clog2(2 + 1);  // job queue counts (ri_cp_nest_jobq)
  localparam int unsigned MQ_D = 2;  // bands whose jobs are pushed but not all done
  localparam int unsigned JW = 16;  // job count width of the band completion marks

  typedef enum logic [3:0] {
    NS_IDLE,   // no command
    NS_BAND,   // take the next band: block row 0
    NS_PASS,   // set up a pass: entry count, the band's first pixel
    NS_GROUP,  // set up a pixel group: pixel count, slice position 0
    NS_PREP,   // slice outputs: last flag, depthwise block-row range
    NS_EMIT,   // push the window fill and the weight job
    NS_NORM,   // reduce ci0 below Cp, advancing the tap
    NS_VJOB,   // push the post-processor job
    NS_GADV,   // reduce ox0 below out_w, advancing the row
    NS_DRAIN   // all jobs pushed: wait for the post-processor
  } ns_state_e;

  // ------------------------------------------------------------ state
  ns_state_e              state_r;
  ns_state_e              state_nxt;
  logic      [      15:0] br_base_nxt;
  logic      [      15:0] br_left_nxt;
  logic      [       7:0] nent_nxt;
  logic      [      31:0] pix_left_nxt;
  logic      [      15:0] oy0_nxt;
  logic      [      15:0] ox0_nxt;
  logic      [       4:0] npix_nxt;
  logic      [      16:0] kc0_nxt;
  logic      [       2:0] ky0_nxt;
  logic      [       2:0] kx0_nxt;
  logic      [      16:0] ci0_nxt;
  logic                   slice_first_nxt;
  logic      [      15:0] br_base_r;  // first block row of the pass
  logic      [      15:0] br_left_r;  // block rows from br_base to the end
  logic      [       7:0] nent_r;  // entries of the pass, 1..E
  logic      [      31:0] pix_left_r;  // pixels from the group's first pixel to the end
  logic      [      15:0] oy0_r;
  logic      [      15:0] ox0_r;
  logic      [       4:0] npix_r;
  logic      [      16:0] kc0_r;  // first tile column of the slice
  logic      [       2:0] ky0_r;
  logic      [       2:0] kx0_r;
  logic      [      16:0] ci0_r;  // channel of the slice's first K element (may exceed Cp)
  logic                   slice_last_r;
  logic                   slice_first_r;
  logic                   cmd_first_r;  // no weight job of this command handed out yet
  logic      [       7:0] br_lo_r;  // the job's range (ri_cp_nest_slice)
  logic      [       7:0] br_hi_r;
  logic                   gend_r;  // INT4: the job's K-slice ends its weight group
  logic      [      15:0] grp_r;  // INT4: its weight group index
  logic                   buf_r;  // running slice count mod 2
  logic                   bank_r;  // running pixel-group count mod 2
  // band
  logic                   band_hs;  // band taken
  logic      [      15:0] band_oy0_r;
  logic      [      31:0] band_npix_r;
  logic      [SPM_AW-1:0] band_in_base_r;
  logic      [SPM_AW-1:0] band_out_base_r;
  logic                   band_last_r;
  logic                   band_end;  // the band's last post-processor job is pushed
  // band completion: mark = post-processor jobs pushed up to the band's last one
  logic      [    JW-1:0] vpush_cnt_r;  // post-processor jobs pushed this command
  logic      [    JW-1:0] vdone_cnt_r;  // post-processor jobs done this command
  logic      [    JW-1:0] mark_r                                                           [MQ_D];
  logic      [       1:0] mark_cnt_r;
  logic                   mark_pop;
  logic                   band_done_r;

  // job queues (ri_cp_nest_jobq)
  logic                   fq_push;
  logic                   fq_ready;
  logic                   wq_ready;
  logic                   vq_push;
  logic                   vq_ready;
  win_fill_t              fill_nxt;
  wsd_job_t               wjob_nxt;
  vpp_job_t               vjob_nxt;
  logic      [    CW-1:0] fq_count;
  logic      [    CW-1:0] wq_count;
  logic                   all_done;
  logic                   run;
  logic      [       4:0] ks;  // tile columns per K-slice of the command
  logic      [       7:0] slice_ch;  // K elements (channels) per K-slice of the command
  logic      [       7:0] pe;  // block rows (entries) per pass: E, or E/2 with INT4

  assign run      = !i_halt && !i_flush;
  assign ks       = i_layer.ks_cols;
  assign slice_ch = {1'b0, i_layer.ks_cols, 2'b00};
  assign pe       = i_layer.wt_int4 ? 8'(E / 2) : 8'(E);

  // ------------------------------------------------------------ FSM
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      NS_IDLE:  if (i_start) state_nxt = NS_BAND;
      NS_DRAIN: begin
        if (i_start) begin
          state_nxt = NS_BAND;
        end else if (all_done) begin
          state_nxt = NS_IDLE;
        end
      end
      NS_BAND:  if (band_hs) state_nxt = NS_PASS;
      NS_PASS:  state_nxt = NS_GROUP;
      NS_GROUP: state_nxt = i_layer.is_pool ? NS_VJOB : NS_PREP;
      NS_PREP:  state_nxt = NS_EMIT;
      NS_EMIT: begin
        if (fq_ready && wq_ready) begin
          state_nxt = slice_last_r ? NS_VJOB : NS_NORM;
        end
      end
      NS_NORM:  if (ci0_r < 17'(i_layer.cp)) state_nxt = NS_PREP;
      NS_VJOB: begin
        if (vq_ready) begin
          if (pix_left_r > 32'(L)) begin
            state_nxt = NS_GADV;
          end else if (br_left_r > 16'(pe)) begin
            state_nxt = NS_PASS;
          end else begin
            state_nxt = band_last_r ? NS_DRAIN : NS_BAND;
          end
        end
      end
      NS_GADV:  if (ox0_r < i_layer.out_w) state_nxt = NS_GROUP;
      default:  state_nxt = NS_IDLE;
    endcase
  end

  assign fq_push      = run && (state_r == NS_EMIT) && fq_ready && wq_ready;
  assign vq_push      = run && (state_r == NS_VJOB) && vq_ready;
  assign o_busy       = (state_r != NS_IDLE);

  // A band is taken only with room for its completion mark.
  assign o_band_ready = run && (state_r == NS_BAND) && (mark_cnt_r < 2'(MQ_D));
  assign band_hs      = i_band_valid && o_band_ready;
  assign band_end     = vq_push && (pix_left_r <= 32'(L)) && (br_left_r <= 16'(pe));

  // ------------------------------------------------------------ pass and group position
  always_comb begin
    br_base_nxt  = br_base_r;
    br_left_nxt  = br_left_r;
    nent_nxt     = nent_r;
    pix_left_nxt = pix_left_r;
    oy0_nxt      = oy0_r;
    ox0_nxt      = ox0_r;
    npix_nxt     = npix_r;
    case (state_r)
      NS_BAND: begin
        br_base_nxt = '0;
        br_left_nxt = i_layer.br_total;
      end
      NS_PASS: begin
        nent_nxt     = (br_left_r > 16'(pe)) ? pe : br_left_r[7:0];
        pix_left_nxt = band_npix_r;
        oy0_nxt      = band_oy0_r;
        ox0_nxt      = '0;
      end
      NS_GROUP: begin
        npix_nxt = (pix_left_r > 32'(L)) ? 5'(L) : pix_left_r[4:0];
      end
      NS_VJOB: begin
        if (vq_ready) begin
          pix_left_nxt = pix_left_r - 32'(L);
          ox0_nxt      = ox0_r + 16'(L);
          if (pix_left_r <= 32'(L)) begin
            br_base_nxt = br_base_r + 16'(pe);
            br_left_nxt = br_left_r - 16'(pe);
          end
        end
      end
      NS_GADV: begin
        if (ox0_r >= i_layer.out_w) begin
          ox0_nxt = ox0_r - i_layer.out_w;
          oy0_nxt = oy0_r + 16'd1;
        end
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------ slice position
  always_comb begin
    kc0_nxt         = kc0_r;
    ky0_nxt         = ky0_r;
    kx0_nxt         = kx0_r;
    ci0_nxt         = ci0_r;
    slice_first_nxt = slice_first_r;
    case (state_r)
      NS_GROUP: begin
        kc0_nxt         = '0;
        ky0_nxt         = '0;
        kx0_nxt         = '0;
        ci0_nxt         = '0;
        slice_first_nxt = 1'b1;
      end
      NS_EMIT: begin
        if (fq_ready && wq_ready) begin
          kc0_nxt         = kc0_r + 17'(ks);
          ci0_nxt         = ci0_r + 17'(slice_ch);
          slice_first_nxt = 1'b0;
        end
      end
      NS_NORM: begin
        if (ci0_r >= 17'(i_layer.cp)) begin
          ci0_nxt = ci0_r - 17'(i_layer.cp);
          if (kx0_r == i_layer.kw - 3'd1) begin
            kx0_nxt = '0;
            ky0_nxt = ky0_r + 3'd1;
          end else begin
            kx0_nxt = kx0_r + 3'd1;
          end
        end
      end
      default: ;
    endcase
  end

  // Position registers: datapath, enabled while the nest runs.
  always_ff @(posedge i_clk) begin
    if (run) begin
      br_base_r     <= br_base_nxt;
      br_left_r     <= br_left_nxt;
      nent_r        <= nent_nxt;
      pix_left_r    <= pix_left_nxt;
      oy0_r         <= oy0_nxt;
      ox0_r         <= ox0_nxt;
      npix_r        <= npix_nxt;
      kc0_r         <= kc0_nxt;
      ky0_r         <= ky0_nxt;
      kx0_r         <= kx0_nxt;
      ci0_r         <= ci0_nxt;
      slice_first_r <= slice_first_nxt;
    end
  end

  // Band registers: datapath, loaded when the band is taken.
  always_ff @(posedge i_clk) begin
    if (band_hs) begin
      band_oy0_r      <= i_band.oy0;
      band_npix_r     <= i_band.npix;
      band_in_base_r  <= i_band.in_base;
      band_out_base_r <= i_band.out_base;
      band_last_r     <= i_band.last;
    end
  end

  // ------------------------------------------------------------ band completion
  // When a band's last post-processor job is pushed, the running push count is its mark;
  // the band is done when the done count reaches the mark (done pulses come in job
  // order, and a job is done only after it was pushed, so the mark is always queued
  // first). At most MQ_D marks wait; o_band_ready keeps a band out while the queue is full.
  logic [JW-1:0] mark_new;
  assign mark_new = vpush_cnt_r + JW'(1);
  assign mark_pop = i_vpp_done && (mark_cnt_r != '0) && (vdone_cnt_r + JW'(1) == mark_r[0]);

  // The decoder keeps its block-row base table across commands with the same image
  // fields; the first weight job of every command makes it reload the table, so an image
  // rewritten in place (same base, tile count and value bytes) is never read stale.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_first_r <= 1'b0;
    end else if (i_start) begin
      cmd_first_r <= 1'b1;
    end else if (fq_push) begin
      cmd_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (i_start && !i_cont)) begin
      vpush_cnt_r <= '0;
      vdone_cnt_r <= '0;
      mark_cnt_r  <= '0;
      band_done_r <= 1'b0;
    end else begin
      vpush_cnt_r <= vpush_cnt_r + JW'(vq_push);
      vdone_cnt_r <= vdone_cnt_r + JW'(i_vpp_done);
      mark_cnt_r  <= mark_cnt_r + 2'(band_end) - 2'(mark_pop);
      band_done_r <= mark_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_pop) begin
      mark_r[0] <= mark_r[1];
    end
    if (band_end) begin
      if (mark_cnt_r - 2'(mark_pop) == 2'd0) begin
        mark_r[0] <= mark_new;
      end else begin
        mark_r[1] <= mark_new;
      end
    end
  end

  assign o_band_done = band_done_r;

  // ------------------------------------------------------------ slice outputs
  ri_cp_nest_slice u_slice (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_prep   (run && state_r == NS_PREP),
      .i_group  (run && state_r == NS_GROUP),
      .i_push   (fq_push),
      .i_layer  (i_layer),
      .i_ks     (ks),
      .i_ch     (slice_ch),
      .i_kc0    (kc0_r),
      .i_ci0    (ci0_r),
      .i_ky0    (ky0_r),
      .i_kx0    (kx0_r),
      .i_br_base(br_base_r),
      .i_nent   (nent_r),
      .o_last   (slice_last_r),
      .o_br_lo  (br_lo_r),
      .o_br_hi  (br_hi_r),
      .o_gend   (gend_r),
      .o_grp    (grp_r)
  );

  always_comb begin
    fill_nxt.in_base   = band_in_base_r;
    fill_nxt.buf_id    = buf_r;
    fill_nxt.oy0       = oy0_r;
    fill_nxt.ox0       = ox0_r;
    fill_nxt.npix      = npix_r;
    fill_nxt.ky0       = ky0_r;
    fill_nxt.kx0       = kx0_r;
    fill_nxt.ci0       = ci0_r[15:0];

    wjob_nxt.cmd_first = cmd_first_r;
    wjob_nxt.pg_first  = slice_first_r;
    wjob_nxt.pg_last   = slice_last_r;
    wjob_nxt.kc0       = kc0_r[15:0];
    wjob_nxt.br_base   = br_base_r;
    wjob_nxt.br_lo     = br_lo_r;
    wjob_nxt.br_hi     = br_hi_r;
    wjob_nxt.br_cnt    = nent_r;
    wjob_nxt.buf_id    = buf_r;
    wjob_nxt.bank      = bank_r;
    wjob_nxt.gend      = gend_r;
    wjob_nxt.grp       = grp_r;

    vjob_nxt.out_base  = band_out_base_r;
    vjob_nxt.bank      = bank_r;
    vjob_nxt.oy0       = oy0_r;
    vjob_nxt.ox0       = ox0_r;
    vjob_nxt.npix      = npix_r;
    vjob_nxt.nent      = nent_r;
    vjob_nxt.ch0       = 16'(br_base_r << 2);
    vjob_nxt.pool      = i_layer.is_pool;
  end

  // ------------------------------------------------------------ job queues
  ri_cp_nest_jobq u_jobq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_start       (i_start),
      .i_cont        (i_cont),
      .i_compute     (o_busy && !i_layer.is_pool),
      .i_csr         (i_csr),
      .o_inj_done    (o_inj_done),
      .i_slice_push  (fq_push),
      .i_fill        (fill_nxt),
      .i_wjob        (wjob_nxt),
      .o_fill_ready  (fq_ready),
      .o_wjob_ready  (wq_ready),
      .i_vjob_push   (vq_push),
      .i_vjob        (vjob_nxt),
      .o_vjob_ready  (vq_ready),
      .o_fill_count  (fq_count),
      .o_wjob_count  (wq_count),
      .o_jobs_done   (all_done),
      .o_par_err     (o_par_err),
      .o_par_err_back(o_par_err_back),
      .i_vjob_hold   (i_vjob_hold),
      .o_fill_valid  (o_fill_valid),
      .i_fill_ready  (i_fill_ready),
      .o_fill        (o_fill),
      .o_wjob_valid  (o_wjob_valid),
      .i_wjob_ready  (i_wjob_ready),
      .o_wjob        (o_wjob),
      .o_vjob_valid  (o_vjob_valid),
      .i_vjob_ready  (i_vjob_ready),
      .o_vjob        (o_vjob),
      .i_vpp_done    (i_vpp_done)
  );

  // The pass being run is the last of the last band: the command's weight jobs need no
  // other base table (the decoder may load the next command's table meanwhile).
  logic last_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      last_pass_r <= 1'b0;
    end else if (state_r == NS_IDLE || state_r == NS_BAND) begin
      last_pass_r <= 1'b0;
    end else if (state_r == NS_PASS) begin
      last_pass_r <= band_last_r && (br_left_r <= 16'(pe));
    end
  end

  assign o_last_pass = last_pass_r;

  // Every fill and weight job of the command is handed out and its last band's mark
  // still waits (so its done pulse comes after this cycle).
  assign o_front_done = (state_r == NS_DRAIN) && !i_start && (fq_count == '0) &&
                        (wq_count == '0) && (mark_cnt_r != '0) && !mark_pop;

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= NS_IDLE;
    end else if ((i_start && !i_cont) || !i_halt) begin
      state_r <= state_nxt;
    end
  end

  // Global alternation of window buffers and accumulator banks (not reset by a flush).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r  <= 1'b0;
      bank_r <= 1'b0;
    end else begin
      if (fq_push) begin
        buf_r <= !buf_r;
      end
      // A pool job drains no bank, so only compute groups advance the bank.
      if (vq_push && !i_layer.is_pool) begin
        bank_r <= !bank_r;
      end
    end
  end

  // ------------------------------------------------------------ elaboration checks
  if (E < 2 || E > 128 || E % 2 != 0 || L < 1 || L > 16 || KS < 2 || KS > 16 ||
      (KS & (KS - 1)) != 0) begin : g_bad_cfg
    $error("ri_cp_nest: even entries 2..128, lanes 1..16, power-of-two 2..16 slice columns");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (state_r == NS_IDLE && !i_cont) || (state_r == NS_DRAIN && i_cont));
  // An overlapped start finds every fill and weight job handed out and no job of the
  // previous command left unpushed; a held queue head of the new command is not offered.
  a_cont_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_cont |-> fq_count == '0 && wq_count == '0 && mark_cnt_r != '0);
  // Band completion: no mark pushed into a full queue, a band done only for a queued
  // mark, marks within the outstanding job count, the last band ends the command.
  a_mark_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    band_end |-> (mark_cnt_r < 2'(MQ_D)) || mark_pop);
  a_mark_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_cnt_r != '0 |-> JW'(mark_r[0] - vdone_cnt_r) != '0 &&
      JW'(mark_r[0] - vdone_cnt_r) <= JW'(vpush_cnt_r - vdone_cnt_r));
  a_band_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == NS_DRAIN && all_done |-> mark_cnt_r == '0);
  a_band_taken_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) band_hs |-> state_r == NS_BAND);
  // A pool command starts no slice.
  a_pool_no_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_layer.is_pool && o_busy |-> !fq_push);
  a_ci0_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == NS_PREP |-> ci0_r < 17'(i_layer.cp));
  // K-slice width: WIN_CH/4 INT8, WIN_CH/8 BF16, with INT4 weights at most G/4; a pass
  // of an INT4 layer covers at most E/2 block rows.
  a_ks_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy && !i_layer.is_pool |-> ks != '0 && ks <= (i_layer.dtype ? 5'(KS / 2) : 5'(KS)) &&
      (i_layer.wt_int4 || ks == (i_layer.dtype ? 5'(KS / 2) : 5'(KS))));
  a_int4_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vjob_valid && i_layer.wt_int4 && !i_vjob_hold |-> o_vjob.nent <= 8'(E / 2));
`endif

endmodule
