// ri_dma_ld_path: load datapath (external memory to scratchpad). Each row goes to the
// burst splitter and, as a realigner job, to the job FIFO. Each burst reserves its beats
// in the reorder buffer and is placed in the AR request register of a load channel,
// alternating between LOAD0 and LOAD1; the AR grant pushes the channel's tracker entry.
// Drained beats are realigned from external to scratchpad alignment and written through
// the request registers (ri_req_reg: the port is driven from flip-flops and
// i_spm_wr_ready only enables them) to the scratchpad write port (byte strobes, per-lane
// poison). Parity: reorder buffer and trackers (FIFO ID 21, ri_dma_rob), realigner job
// FIFO (ID 25, ri_dma_jobq: a failing job is held back and the task waits for its abort).
// i_abort: pending AR requests are withdrawn (never granted), drained and realigned data
// is dropped; o_drained rises when no burst is outstanding and no write is pending, and
// the top then pulses i_flush. One beat per cycle from R to the scratchpad.
module ri_dma_ld_path
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned BW = $clog2(NBY),
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned RW = $clog2(CFG.ROB_BEATS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    input  logic                                      i_abort,
    // rows of a load task
    input  logic                                      i_row_valid,
    output logic                                      o_row_ready,
    input  dma_row_t                                  i_row,
    // AR requests of the two load channels
    output logic     [               1:0]             o_ar_valid,
    input  logic     [               1:0]             i_ar_ready,
    output logic     [               1:0][AXI_AW-1:0] o_ar_addr,
    output logic     [               1:0][ BLENW-1:0] o_ar_len,
    // captured R beats of the load channels
    input  logic                                      i_r_valid,
    input  logic                                      i_r_ch,
    input  logic     [            WB-1:0]             i_r_data,
    input  logic     [          NSUB-1:0]             i_r_poison,
    input  logic     [               1:0]             i_r_resp,
    input  logic                                      i_r_last,
    // scratchpad write port
    output logic                                      o_spm_wr_valid,
    input  logic                                      i_spm_wr_ready,
    output logic     [            WA-1:0]             o_spm_wr_addr,
    output logic     [            WB-1:0]             o_spm_wr_data,
    output logic     [           NBY-1:0]             o_spm_wr_strb,
    output logic     [          NSUB-1:0]             o_spm_wr_poison,
    // status and reports
    output logic                                      o_err_valid,
    output logic     [               3:0]             o_err_cls,
    output logic     [        AXI_AW-1:0]             o_err_addr,
    output logic     [               1:0]             o_err_resp,
    output logic                                      o_err_ch,
    // reorder-buffer parity: injection, errors (pulses; none while aborting)
    input  logic                                      i_flip_data,
    input  logic                                      i_flip_ctrl,
    output logic                                      o_par_data_err,
    output logic                                      o_par_ctrl_err,
    // realigner job FIFO parity: injection of the next push, error (pulse)
    input  logic                                      i_flip_job,
    output logic                                      o_job_push,
    output logic                                      o_par_job_err,
    output logic     [               1:0][AXI_AW-1:0] o_oldest_addr,
    output logic     [$clog2(NSUB+1)-1:0]             o_poison_lanes,
    output logic                                      o_busy,
    output logic                                      o_drained
);

  // Rows in flight: as many as the reads the load channels may have outstanding, so rows
  // shorter than a burst are limited by the AXI limit rather than by this FIFO.
  localparam int unsigned JOB_D = (CFG.AXI_MAX_RD > 4) ? CFG.AXI_MAX_RD : 4;
  localparam int unsigned JOBW = $bits(dma_rjob_t);
  localparam int unsigned SLW = WA + WB + NBY + NSUB;  // {addr, data, strb, poison}

  // ---------------------------------------------------------------- row fan-out
  logic      job_push_ready;
  logic      split_row_valid;
  logic      split_row_ready;
  dma_rjob_t job_in;
  logic      job_valid;
  logic      job_ready;
  dma_rjob_t job_head;
  logic      job_busy;

  // A row is taken when the splitter cuts its first burst; the job FIFO must have room.
  assign split_row_valid = i_row_valid && job_push_ready;
  assign o_row_ready     = split_row_ready;

  always_comb begin
    job_in           = '0;
    job_in.src_off   = OFFW'(i_row.ext_addr[BW-1:0]);
    job_in.dst_off   = OFFW'(i_row.spm_addr[BW-1:0]);
    job_in.dst_end   = OFFW'(BW'(i_row.spm_addr[BW-1:0] + BW'(i_row.bytes - 16'd1)));
    job_in.src_beats = i_row.ext_beats;
    job_in.dst_words = i_row.spm_words;
    job_in.dst_word  = SPM_AW'(i_row.spm_addr >> BW);
  end

  ri_dma_jobq #(
      .WIDTH(JOBW),
      .DEPTH(JOB_D)
  ) u_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_abort     (i_abort),
      .i_push_valid(split_row_ready),
      .o_push_ready(job_push_ready),
      .i_push_data (job_in),
      .i_flip      (i_flip_job),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_ready),
      .o_pop_data  (job_head),
      .o_par_err   (o_par_job_err),
      .o_busy      (job_busy)
  );

  assign o_job_push = split_row_ready;

  // ---------------------------------------------------------------- bursts
  logic       burst_valid;
  logic       burst_ready;
  dma_burst_t burst;
  logic       split_idle;

  ri_dma_burst_split #(
      .CFG(CFG)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_row_valid  (split_row_valid),
      .o_row_ready  (split_row_ready),
      .i_row        (i_row),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_ready),
      .o_burst      (burst),
      .o_idle       (split_idle)
  );

  // ---------------------------------------------------------------- channel assignment
  logic                  sel_r;  // channel of the next burst
  logic        [    1:0] req_valid_r;
  dma_rd_trk_t           req_r                               [2];
  logic                  rsv_ok;
  logic        [ RW-1:0] rsv_slot;
  logic        [BLENW:0] rsv_beats;
  logic        [    1:0] ar_fire;
  dma_rd_trk_t           trk_in                              [2];

  assign rsv_beats   = (BLENW + 1)'(burst.len) + (BLENW + 1)'(1);
  assign burst_ready = burst_valid && !i_abort && rsv_ok && !req_valid_r[sel_r];

  for (genvar c = 0; c < 2; c++) begin : g_ch
    assign o_ar_valid[c] = req_valid_r[c] && !i_abort;
    assign o_ar_addr[c]  = req_r[c].addr;
    assign o_ar_len[c]   = req_r[c].len;
    assign ar_fire[c]    = o_ar_valid[c] && i_ar_ready[c];
    assign trk_in[c]     = req_r[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        req_valid_r[c] <= 1'b0;
      end else if (i_abort || ar_fire[c]) begin
        req_valid_r[c] <= 1'b0;
      end else if (burst_ready && (sel_r == 1'(c))) begin
        req_valid_r[c] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (burst_ready && (sel_r == 1'(c))) begin
        req_r[c].addr <= burst.addr;
        req_r[c].len  <= burst.len;
        req_r[c].slot <= 8'(rsv_slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sel_r <= 1'b0;
    end else if (burst_ready) begin
      sel_r <= !sel_r;
    end
  end

  // ---------------------------------------------------------------- reorder buffer
  logic            rob_beat_valid;
  logic            rob_beat_ready;
  logic            rob_par_data_err;
  logic            rob_par_ctrl_err;
  logic [  WB-1:0] rob_beat_data;
  logic [NSUB-1:0] rob_beat_poison;
  logic            rob_empty;
  logic [     1:0] trk_empty;

  ri_dma_rob #(
      .CFG(CFG)
  ) u_rob (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_rsv_take     (burst_ready),
      .i_rsv_beats    (rsv_beats),
      .o_rsv_ok       (rsv_ok),
      .o_rsv_slot     (rsv_slot),
      .i_trk_push     (ar_fire),
      .i_trk          (trk_in),
      .o_trk_empty    (trk_empty),
      .o_trk_head_addr(o_oldest_addr),
      .i_r_valid      (i_r_valid),
      .i_r_ch         (i_r_ch),
      .i_r_data       (i_r_data),
      .i_r_poison     (i_r_poison),
      .i_r_resp       (i_r_resp),
      .i_r_last       (i_r_last),
      .o_err_valid    (o_err_valid),
      .o_err_cls      (o_err_cls),
      .o_err_addr     (o_err_addr),
      .o_err_resp     (o_err_resp),
      .o_err_ch       (o_err_ch),
      .i_flip_data    (i_flip_data),
      .i_flip_ctrl    (i_flip_ctrl),
      .o_par_data_err (rob_par_data_err),
      .o_par_ctrl_err (rob_par_ctrl_err),
      .o_beat_valid   (rob_beat_valid),
      .i_beat_ready   (rob_beat_ready),
      .o_beat_data    (rob_beat_data),
      .o_beat_poison  (rob_beat_poison),
      .o_empty        (rob_empty)
  );

  // ---------------------------------------------------------------- realigner
  logic              ra_beat_ready;
  logic              ra_word_valid;
  logic              ra_word_ready;
  logic [    WB-1:0] ra_word_data;
  logic [   NBY-1:0] ra_word_strb;
  logic [  NSUB-1:0] ra_word_poison;
  logic [SPM_AW-1:0] ra_word_addr;
  logic              ra_word_last;
  logic              ra_idle;
  logic              sl_in_ready;
  logic              sl_busy;
  logic [   SLW-1:0] sl_data;

  // Under abort the drained beats and any realigned word are dropped.
  assign rob_beat_ready = i_abort || ra_beat_ready;
  // Beats dropped by an abort belong to a command that already failed.
  assign o_par_data_err = rob_par_data_err && !i_abort;
  assign o_par_ctrl_err = rob_par_ctrl_err && !i_abort;

  ri_dma_realign #(
      .CFG(CFG)
  ) u_realign (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_job_valid  (job_valid),
      .o_job_ready  (job_ready),
      .i_job        (job_head),
      .i_beat_valid (rob_beat_valid && !i_abort),
      .o_beat_ready (ra_beat_ready),
      .i_beat_data  (rob_beat_data),
      .i_beat_poison(rob_beat_poison),
      .o_word_valid (ra_word_valid),
      .i_word_ready (ra_word_ready),
      .o_word_data  (ra_word_data),
      .o_word_strb  (ra_word_strb),
      .o_word_poison(ra_word_poison),
      .o_word_addr  (ra_word_addr),
      .o_word_last  (ra_word_last),
      .o_idle       (ra_idle)
  );

  assign ra_word_ready = i_abort || sl_in_ready;

  // The write port is driven from the request registers; under abort the parked word is
  // dropped with the other realigned words.
  ri_req_reg #(
      .WIDTH(SLW)
  ) u_wr_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_drop (i_abort),
      .i_valid(ra_word_valid && !i_abort),
      .o_ready(sl_in_ready),
      .i_data ({WA'(ra_word_addr), ra_word_data, ra_word_strb, ra_word_poison}),
      .o_valid(o_spm_wr_valid),
      .i_ready(i_spm_wr_ready),
      .o_data (sl_data),
      .o_busy (sl_busy)
  );

  assign o_spm_wr_addr   = sl_data[SLW-1-:WA];
  assign o_spm_wr_data   = sl_data[NBY+NSUB+:WB];
  assign o_spm_wr_strb   = sl_data[NSUB+:NBY];
  assign o_spm_wr_poison = sl_data[NSUB-1:0];

  logic [$clog2(NSUB+1)-1:0] wr_pois_cnt;

  ri_popcount #(
      .WIDTH(NSUB)
  ) u_pois_cnt (
      .i_data (o_spm_wr_poison),
      .o_count(wr_pois_cnt)
  );

  assign o_poison_lanes = (o_spm_wr_valid && i_spm_wr_ready) ? wr_pois_cnt : '0;

  // ---------------------------------------------------------------- status
  assign o_busy    = !split_idle || job_busy || !ra_idle || (|req_valid_r) || !rob_empty
                     || sl_busy || !(&trk_empty);
  assign o_drained = (&trk_empty) && !(|req_valid_r) && !sl_busy;

  logic unused_ok;
  assign unused_ok = &{1'b0, ra_word_last, burst.last, ra_word_addr};

`ifndef SYNTHESIS
  a_spm_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spm_wr_valid && !i_spm_wr_ready |=> o_spm_wr_valid
      && $stable(
      {o_spm_wr_addr, o_spm_wr_data, o_spm_wr_strb, o_spm_wr_poison}
  ));
  a_ar_stable0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_ar_valid[0] && !i_ar_ready[0] |=> (o_ar_valid[0] || i_abort)
      && $stable(
      {o_ar_addr[0], o_ar_len[0]}
  ));
  a_ar_stable1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_ar_valid[1] && !i_ar_ready[1] |=> (o_ar_valid[1] || i_abort)
      && $stable(
      {o_ar_addr[1], o_ar_len[1]}
  ));
  a_no_burst_under_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |-> (o_ar_valid == 2'b00) && !burst_ready);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) split_row_ready |-> job_push_ready);
`endif

endmodule
