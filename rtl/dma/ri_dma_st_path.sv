// ri_dma_st_path: store datapath (scratchpad to external memory). Each row goes to the
// scratchpad read sequencer, to the realigner job FIFO and to the burst splitter. A
// scratchpad read is issued only when the response FIFO has room for it (fixed latency,
// no response backpressure). Responses are realigned from scratchpad to external
// alignment into the W buffer. An AW is requested only when all beats of its burst are
// in the W buffer, so W never waits on the scratchpad and an abort never strands an
// issued burst. B responses pop the address tracker; SLVERR/DECERR is reported.
// i_abort: no new scratchpad read and no new AW; beats of granted bursts still go out;
// o_drained rises when no read, W beat or B response is pending, then the top pulses
// i_flush. One beat per cycle from scratchpad to W.
// The scratchpad read port is driven from the request registers (ri_req_reg), so
// i_spm_rd_ready only enables them. Parity (internal FIFO IDs), each checked on read:
// W buffer (22): one bit per 64-bit lane over {poison, data} and one over the strobes,
// checked as the beat leaves: a failing lane leaves poisoned (o_par_data_err), a failing
// strobe field leaves with no strobe set, so the beat writes nothing (o_par_ctrl_err).
// Read-row FIFO (24) and realigner job FIFO (25), ri_dma_jobq: a failing entry is held
// back, so the task waits for its abort. Response FIFO (26): one bit per lane over
// {poison, data}, checked as the beat enters its head register: a failing lane goes on
// poisoned. B tracker (27): one bit per entry, checked at its B response (fatal class).
// i_flip_* invert the parity of the write in their cycle.
module ri_dma_st_path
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
    localparam int unsigned BCW = $clog2(CFG.AXI_MAX_WR + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_abort,
    // rows of a store task
    input  logic                          i_row_valid,
    output logic                          o_row_ready,
    input  dma_row_t                      i_row,
    // scratchpad read port
    output logic                          o_spm_rd_valid,
    input  logic                          i_spm_rd_ready,
    output logic     [            WA-1:0] o_spm_rd_addr,
    input  logic                          i_spm_rd_rsp_valid,
    input  logic     [            WB-1:0] i_spm_rd_rsp_data,
    input  logic     [          NSUB-1:0] i_spm_rd_rsp_poison,
    // AW and W requests to the manager, B responses of the store ID
    output logic                          o_aw_valid,
    input  logic                          i_aw_ready,
    output logic     [        AXI_AW-1:0] o_aw_addr,
    output logic     [         BLENW-1:0] o_aw_len,
    output logic                          o_w_valid,
    input  logic                          i_w_ready,
    output logic     [            WB-1:0] o_w_data,
    output logic     [           NBY-1:0] o_w_strb,
    output logic     [          NSUB-1:0] o_w_poison,
    input  logic                          i_b_valid,
    input  logic     [               1:0] i_b_resp,
    input  logic     [           BCW-1:0] i_b_outstanding,
    // status and reports
    // W buffer parity: injection, errors (pulses; none while aborting)
    input  logic                          i_flip_data,
    input  logic                          i_flip_ctrl,
    output logic                          o_par_data_err,
    output logic                          o_par_ctrl_err,
    output logic                          o_wb_push,            // a W buffer write this cycle
    // row job (24), realigner job (25), response (26) and B tracker (27) parity
    input  logic                          i_flip_row,
    input  logic                          i_flip_job,
    input  logic                          i_flip_rsp,
    input  logic                          i_flip_btrk,
    output logic                          o_row_push,           // row into both job FIFOs
    output logic                          o_par_row_err,
    output logic                          o_par_job_err,
    output logic                          o_par_rsp_err,
    output logic                          o_par_btrk_err,
    output logic                          o_err_valid,
    output logic     [        AXI_AW-1:0] o_err_addr,
    output logic     [               1:0] o_err_resp,
    output logic     [        AXI_AW-1:0] o_oldest_addr,
    output logic     [$clog2(NSUB+1)-1:0] o_poison_lanes,
    output logic                          o_busy,
    output logic                          o_drained
);

  localparam int unsigned JOB_D = 4;
  localparam int unsigned JOBW = $bits(dma_rjob_t);
  localparam int unsigned RD_D = 4;
  localparam int unsigned RDW = SPM_AW + BEATW;  // {first word, words}
  // Response slots: a read is counted from the cycle after its request until the cycle
  // after its response leaves the FIFO for the head register, SPM_RD_LAT + 2 cycles, so
  // one read per cycle needs one slot more.
  localparam int unsigned RSP_D = SPM_RD_LAT + 3;
  localparam int unsigned RSPW = WB + NSUB;  // {poison, data} of a response
  localparam int unsigned RSPEW = RSPW + NSUB;  // stored: {lane parity, poison, data}
  localparam int unsigned RSPCW = $clog2(RSP_D + 1);
  localparam int unsigned WBUF_D = 2 * MAX_BURST;
  localparam int unsigned WBW = WB + NBY + 2 * NSUB + 1;  // {data, strb, dpar, spar, pois}
  localparam int unsigned WBCW = $clog2(WBUF_D + 1);
  // The manager frees an outstanding slot at the B handshake, one cycle before the
  // registered B pops the tracker: one extra entry covers a grant in that cycle.
  localparam int unsigned BTRK_D = CFG.AXI_MAX_WR + 1;

  logic      [                 2:0] perr;  // ri_fifo parity outputs (parity kept outside)
  logic      [$clog2(BTRK_D+1)-1:0] btrk_count;

  // ---------------------------------------------------------------- row fan-out
  logic                             job_push_ready;
  logic                             rd_push_ready;
  logic                             split_row_valid;
  logic                             split_row_ready;
  dma_rjob_t                        job_in;
  logic                             job_valid;
  logic                             job_ready;
  dma_rjob_t                        job_head;
  logic                             job_busy;

  assign split_row_valid = i_row_valid && job_push_ready && rd_push_ready;
  assign o_row_ready     = split_row_ready;

  always_comb begin
    job_in           = '0;
    job_in.src_off   = OFFW'(i_row.spm_addr[BW-1:0]);
    job_in.dst_off   = OFFW'(i_row.ext_addr[BW-1:0]);
    job_in.dst_end   = OFFW'(BW'(i_row.ext_addr[BW-1:0] + BW'(i_row.bytes - 16'd1)));
    job_in.src_beats = i_row.spm_words;
    job_in.dst_words = i_row.ext_beats;
    job_in.dst_word  = '0;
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

  assign o_row_push = split_row_ready;

  // ---------------------------------------------------------------- scratchpad reads
  logic              rd_valid;
  logic              rd_pop;
  logic [   RDW-1:0] rd_head;
  logic [SPM_AW-1:0] rd_first;
  logic [ BEATW-1:0] rd_words;
  logic [ BEATW-1:0] rd_idx_r;  // words of the head row already requested
  logic              rd_busy;
  logic [ RSPCW-1:0] inflight_r;  // reads requested, response not yet in the FIFO
  logic [ RSPCW-1:0] rsp_count;
  logic              rq_ready;  // the next-request register is free (a register)
  logic              rq_issue;
  logic              rq_busy;

  ri_dma_jobq #(
      .WIDTH(RDW),
      .DEPTH(RD_D)
  ) u_rd_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_abort     (i_abort),
      .i_push_valid(split_row_ready),
      .o_push_ready(rd_push_ready),
      .i_push_data ({SPM_AW'(i_row.spm_addr >> BW), i_row.spm_words}),
      .i_flip      (i_flip_row),
      .o_pop_valid (rd_valid),
      .i_pop_ready (rd_pop),
      .o_pop_data  (rd_head),
      .o_par_err   (o_par_row_err),
      .o_busy      (rd_busy)
  );

  assign rd_first = rd_head[RDW-1-:SPM_AW];
  assign rd_words = rd_head[BEATW-1:0];
  // Reserve the response slot when the request enters the request registers. The issue
  // depends on registers only: i_spm_rd_ready reaches the request registers alone.
  assign rq_issue = rq_ready && rd_valid && !i_abort && (32'(inflight_r) + 32'(rsp_count) < RSP_D);
  assign rd_pop   = rq_issue && (rd_idx_r == rd_words - BEATW'(1));

  logic [BEATW-1:0] rd_idx_nxt;
  logic [RSPCW-1:0] inflight_nxt;

  always_comb begin
    rd_idx_nxt = rd_idx_r;
    if (i_flush || rd_pop) begin
      rd_idx_nxt = '0;
    end else if (rq_issue) begin
      rd_idx_nxt = rd_idx_r + BEATW'(1);
    end
    inflight_nxt = inflight_r + RSPCW'(rq_issue) - RSPCW'(i_spm_rd_rsp_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_idx_r   <= '0;
      inflight_r <= '0;
    end else begin
      rd_idx_r   <= rd_idx_nxt;
      inflight_r <= inflight_nxt;
    end
  end

  // Registered requests are still offered under abort: their response slots are reserved
  // and the drain waits for their responses.
  ri_req_reg #(
      .WIDTH(WA)
  ) u_rd_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_drop (1'b0),
      .i_valid(rq_issue),
      .o_ready(rq_ready),
      .i_data (WA'(rd_first + SPM_AW'(rd_idx_r))),
      .o_valid(o_spm_rd_valid),
      .i_ready(i_spm_rd_ready),
      .o_data (o_spm_rd_addr),
      .o_busy (rq_busy)
  );

  // ---------------------------------------------------------------- responses, realigner
  logic              rsp_push_ready;
  logic              rsp_fifo_valid;
  logic              rsp_fifo_pop;
  logic [ RSPEW-1:0] rsp_fifo_head;
  logic [  NSUB-1:0] rsp_par;
  logic [  NSUB-1:0] rsp_bad;
  logic              rsp_hd_in_ready;
  logic              rsp_valid;
  logic              rsp_ready;
  logic [  RSPW-1:0] rsp_head;
  logic              ra_beat_ready;
  logic              ra_word_valid;
  logic              ra_word_ready;
  logic [    WB-1:0] ra_word_data;
  logic [   NBY-1:0] ra_word_strb;
  logic [  NSUB-1:0] ra_word_poison;
  logic [SPM_AW-1:0] ra_word_addr;
  logic              ra_word_last;
  logic              ra_idle;

  // Lane parity of the response as it is written (injection: lane 0 of the next push).
  assign rsp_par = NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(i_spm_rd_rsp_data), MAX_LANES'(i_spm_rd_rsp_poison), NSUB
  )) ^ NSUB'(i_flip_rsp);

  ri_fifo #(
      .WIDTH (RSPEW),
      .DEPTH (RSP_D),
      .PARITY(0)
  ) u_rsp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_spm_rd_rsp_valid),
      .o_push_ready(rsp_push_ready),
      .i_push_data ({rsp_par, i_spm_rd_rsp_poison, i_spm_rd_rsp_data}),
      .o_pop_valid (rsp_fifo_valid),
      .i_pop_ready (rsp_fifo_pop),
      .o_pop_data  (rsp_fifo_head),
      .o_count     (rsp_count),
      .o_parity_err(perr[0])
  );

  // Checked on the move into the head register: a failing lane goes on poisoned.
  assign rsp_bad = rsp_fifo_head[RSPW+:NSUB] ^ NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(rsp_fifo_head[WB-1:0]), MAX_LANES'(rsp_fifo_head[WB+:NSUB]), NSUB
  ));
  assign rsp_fifo_pop = rsp_fifo_valid && rsp_hd_in_ready && !i_flush;
  assign o_par_rsp_err = rsp_fifo_pop && (|rsp_bad) && !i_abort;

  // Under abort the responses and realigned words are dropped; the flush empties the
  // head register with the FIFO.
  assign rsp_ready = i_abort || ra_beat_ready || i_flush;

  ri_reg_slice #(
      .WIDTH(RSPW)
  ) u_rsp_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_fifo_valid && !i_flush),
      .o_ready(rsp_hd_in_ready),
      .i_data ({rsp_fifo_head[WB+:NSUB] | rsp_bad, rsp_fifo_head[WB-1:0]}),
      .o_valid(rsp_valid),
      .i_ready(rsp_ready),
      .o_data (rsp_head)
  );

  ri_dma_realign #(
      .CFG(CFG)
  ) u_realign (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_job_valid  (job_valid),
      .o_job_ready  (job_ready),
      .i_job        (job_head),
      .i_beat_valid (rsp_valid && !i_abort),
      .o_beat_ready (ra_beat_ready),
      .i_beat_data  (rsp_head[WB-1:0]),
      .i_beat_poison(rsp_head[RSPW-1:WB]),
      .o_word_valid (ra_word_valid),
      .i_word_ready (ra_word_ready),
      .o_word_data  (ra_word_data),
      .o_word_strb  (ra_word_strb),
      .o_word_poison(ra_word_poison),
      .o_word_addr  (ra_word_addr),
      .o_word_last  (ra_word_last),
      .o_idle       (ra_idle)
  );

  // ---------------------------------------------------------------- W buffer
  logic            wb_push;
  logic            wb_push_ready;
  logic            wb_valid;
  logic [ WBW-1:0] wb_head;
  logic [WBCW-1:0] wb_count;
  logic [WBCW-1:0] uncommitted_r;  // buffered beats not yet claimed by a granted AW
  logic            w_fire;
  logic [NSUB-1:0] wb_dpar;
  logic            wb_spar;

  assign ra_word_ready = i_abort || wb_push_ready;
  assign wb_push       = ra_word_valid && !i_abort && wb_push_ready;

  ri_fifo #(
      .WIDTH (WBW),
      .DEPTH (WBUF_D),
      .PARITY(0)
  ) u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(wb_push),
      .o_push_ready(wb_push_ready),
      .i_push_data ({ra_word_data, ra_word_strb, wb_dpar, wb_spar, ra_word_poison}),
      .o_pop_valid (wb_valid),
      .i_pop_ready (i_w_ready),
      .o_pop_data  (wb_head),
      .o_count     (wb_count),
      .o_parity_err(perr[1])
  );

  // Parity: computed on the push, checked on the head.
  logic [NSUB-1:0] hd_pois;
  logic [ NBY-1:0] hd_strb;
  logic [NSUB-1:0] hd_dbad;
  logic            hd_sbad;

  assign wb_dpar = NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(ra_word_data), MAX_LANES'(ra_word_poison), NSUB
  )) ^ NSUB'(i_flip_data);
  assign wb_spar = (^ra_word_strb) ^ i_flip_ctrl;
  assign o_wb_push = wb_push;

  assign hd_pois = wb_head[NSUB-1:0];
  assign hd_strb = wb_head[2*NSUB+1+:NBY];
  assign hd_dbad = wb_head[NSUB+1+:NSUB] ^ NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(wb_head[WBW-1-:WB]), MAX_LANES'(hd_pois), NSUB
  ));
  assign hd_sbad = wb_head[NSUB] ^ (^hd_strb);

  assign o_w_valid = wb_valid;
  assign o_w_data = wb_head[WBW-1-:WB];
  assign o_w_strb = hd_sbad ? '0 : hd_strb;
  assign o_w_poison = hd_pois | hd_dbad;
  assign w_fire = wb_valid && i_w_ready;
  assign o_par_data_err = w_fire && (|hd_dbad) && !i_abort;
  assign o_par_ctrl_err = w_fire && hd_sbad && !i_abort;

  logic [$clog2(NSUB+1)-1:0] w_pois_cnt;

  ri_popcount #(
      .WIDTH(NSUB)
  ) u_pois_cnt (
      .i_data (o_w_poison),
      .o_count(w_pois_cnt)
  );

  assign o_poison_lanes = w_fire ? w_pois_cnt : '0;

  // ---------------------------------------------------------------- AW and B
  logic                    burst_valid;
  dma_burst_t              burst;
  logic                    split_idle;
  logic                    aw_fire;
  logic                    btrk_push_ready;
  logic                    btrk_valid;
  logic       [  AXI_AW:0] btrk_word;  // {parity, burst address}
  logic       [AXI_AW-1:0] btrk_head;
  logic                    btrk_bad;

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
      .i_burst_ready(aw_fire),
      .o_burst      (burst),
      .o_idle       (split_idle)
  );

  assign o_aw_valid = burst_valid && !i_abort && (WBCW'(burst.len) < uncommitted_r);
  assign o_aw_addr  = burst.addr;
  assign o_aw_len   = burst.len;
  assign aw_fire    = o_aw_valid && i_aw_ready;

  logic [WBCW-1:0] uncommitted_nxt;

  always_comb begin
    uncommitted_nxt = uncommitted_r + WBCW'(wb_push);
    if (aw_fire) begin
      uncommitted_nxt = uncommitted_nxt - WBCW'(burst.len) - WBCW'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      uncommitted_r <= '0;
    end else begin
      uncommitted_r <= uncommitted_nxt;
    end
  end

  ri_fifo #(
      .WIDTH (AXI_AW + 1),
      .DEPTH (BTRK_D),
      .PARITY(0)
  ) u_btrk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(aw_fire),
      .o_push_ready(btrk_push_ready),
      .i_push_data ({(^burst.addr) ^ i_flip_btrk, burst.addr}),
      .o_pop_valid (btrk_valid),
      .i_pop_ready (i_b_valid),
      .o_pop_data  (btrk_word),
      .o_count     (btrk_count),
      .o_parity_err(perr[2])
  );

  // Checked when a B response pops the entry, under abort too (the class is fatal); the
  // response itself is used as usual, and a WR_BUS report does not carry the entry.
  assign btrk_head      = btrk_word[AXI_AW-1:0];
  assign btrk_bad       = ^btrk_word;
  assign o_par_btrk_err = i_b_valid && btrk_bad;

  assign o_err_valid    = i_b_valid && i_b_resp[1];
  assign o_err_addr     = btrk_bad ? '0 : btrk_head;
  assign o_err_resp     = i_b_resp;
  assign o_oldest_addr  = btrk_head;

  // ---------------------------------------------------------------- status
  logic committed_pending;  // W beats of granted bursts still in the buffer

  assign committed_pending = (wb_count != uncommitted_r);
  assign o_busy    = rd_busy || rq_busy || (inflight_r != '0) || rsp_fifo_valid || rsp_valid
                     || job_busy || !ra_idle || wb_valid || !split_idle
                     || (i_b_outstanding != '0) || btrk_valid;
  assign o_drained = !rq_busy && (inflight_r == '0) && !committed_pending
                     && (i_b_outstanding == '0) && !btrk_valid;

  logic unused_ok;
  assign unused_ok = &{1'b0, ra_word_addr, ra_word_last, perr, burst.last, btrk_count};

`ifndef SYNTHESIS
  a_spm_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spm_rd_valid && !i_spm_rd_ready |=> o_spm_rd_valid && $stable(
      o_spm_rd_addr
  ));
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spm_rd_rsp_valid |-> rsp_push_ready);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_spm_rd_rsp_valid |-> (inflight_r != '0));
  a_commit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uncommitted_r <= wb_count);
  a_w_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> committed_pending);
  a_btrk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> btrk_push_ready);
  a_b_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> btrk_valid);
  a_no_aw_under_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !o_aw_valid && !rq_issue);
  a_spm_rd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spm_rd_valid && i_spm_rd_ready |-> ##SPM_RD_LAT i_spm_rd_rsp_valid);
`endif

endmodule
