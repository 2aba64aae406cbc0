// ri_cp_nest_jobq: output job queues of the loop nest (ri_cp_nest). Three 2-entry FIFOs
// hold the window fills, weight jobs and post-processor jobs the nest pushes, each entry
// with one even-parity bit (internal FIFO IDs 0 fill, 1 weight job, 2 post-processor job;
// ri_fifo_inj flips the bit of the next write). A head that fails its check is never
// handed out and is reported once (o_par_err, or o_par_err_back for a post-processor job
// of the previous command); the abort's flush removes it. Bank barrier: a weight job
// marked pg_first leaves only while at most one pixel group is outstanding at the
// post-processor (groups started minus done pulses). Command overlap: at a start with
// i_cont every queued post-processor job is the previous command's; while i_vjob_hold is
// high only those are handed out. No job is handed out in the flush cycle. The counters
// of started groups, handed-out and done post-processor jobs restart at a start without
// i_cont and run on across an overlapped start. Handshakes: pushes valid/ready (ready
// is the FIFO's room), outputs valid/ready from the FIFO heads; o_jobs_done when the
// queues are empty and every handed-out post-processor job is done.
module ri_cp_nest_jobq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    localparam int unsigned FQ_D = 2,
    localparam int unsigned CW   = $clog2(FQ_D + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,         // abort: drop every queued job
    input  logic               i_start,         // the nest starts a command
    input  logic               i_cont,          // with i_start: overlapped start
    /* verilator lint_off UNUSEDSIGNAL */  // assertions only
    input  logic               i_compute,       // a compute command runs (not pool)
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the injection fields are used
    input  csr_t               i_csr,           // INJ_FIFO error injection
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               o_inj_done,      // single-shot injection applied (pulse)
    // pushes from the nest: fill and weight job together, post-processor job alone
    input  logic               i_slice_push,    // fill and weight job pushed
    input  win_fill_t          i_fill,
    input  wsd_job_t           i_wjob,
    output logic               o_fill_ready,    // room in the fill queue
    output logic               o_wjob_ready,    // room in the weight-job queue
    input  logic               i_vjob_push,     // post-processor job pushed
    input  vpp_job_t           i_vjob,
    output logic               o_vjob_ready,    // room in the post-processor job queue
    output logic      [CW-1:0] o_fill_count,    // entries held
    output logic      [CW-1:0] o_wjob_count,
    // queue state and parity
    output logic               o_jobs_done,     // queues empty, every job handed out done
    output logic               o_par_err,       // a head failed its parity check (pulse)
    output logic               o_par_err_back,  // ... a post-processor job of the previous
    input  logic               i_vjob_hold,     // hand out the previous command's jobs only
    // window fills
    output logic               o_fill_valid,
    input  logic               i_fill_ready,
    output win_fill_t          o_fill,
    // weight jobs
    output logic               o_wjob_valid,
    input  logic               i_wjob_ready,
    output wsd_job_t           o_wjob,
    // post-processor jobs
    output logic               o_vjob_valid,
    input  logic               i_vjob_ready,
    output vpp_job_t           o_vjob,
    input  logic               i_vpp_done       // one pulse per job done, in job order
);

  localparam int unsigned NQ = 3;  // job FIFOs (internal FIFO IDs 0..2)

  // ------------------------------------------------------------ signals
  logic                           fq_pop_valid;
  logic                           fq_pop;
  logic                           wq_pop_valid;
  logic                           wq_pop;
  logic                           vq_pop_valid;
  logic                           vq_pop;
  wsd_job_t                       wq_head;
  logic     [             CW-1:0] vq_count;
  logic     [$bits(win_fill_t):0] fq_word;  // {parity, entry}
  logic     [ $bits(wsd_job_t):0] wq_word;
  logic     [ $bits(vpp_job_t):0] vq_word;
  logic     [             NQ-1:0] q_bad;  // head valid and failing its parity
  logic     [             NQ-1:0] bad_seen_r;  // that head was reported
  logic     [             NQ-1:0] inj_flip;
  logic     [             NQ-1:0] inj_wr;
  logic     [             NQ-1:0] inj_flip_data;
  logic     [             NQ-1:0] inj_flip_ctrl;
  logic     [             NQ-1:0] q_perr_unused;
  logic                           fq_perr;
  logic                           wq_perr;
  logic                           vq_perr;
  logic                           barrier_ok;
  logic                           vq_head_back;  // the queue head is the previous command's
  logic     [                7:0] grp_started_r;  // pg_first weight jobs handed out this command
  logic     [                7:0] vjob_out_r;  // post-processor jobs handed out this command
  logic     [                7:0] vpp_done_r;  // post-processor jobs done this command
  logic     [             CW-1:0] back_left_r;
  logic     [             CW-1:0] back_left_nxt;

  // ------------------------------------------------------------ FIFOs
  ri_fifo #(
      .WIDTH ($bits(win_fill_t) + 1),
      .DEPTH (FQ_D),
      .PARITY(1'b0)
  ) u_fill_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_slice_push),
      .o_push_ready(o_fill_ready),
      .i_push_data ({(^i_fill) ^ inj_flip[0], i_fill}),
      .o_pop_valid (fq_pop_valid),
      .i_pop_ready (fq_pop),
      .o_pop_data  (fq_word),
      .o_count     (o_fill_count),
      .o_parity_err(q_perr_unused[0])
  );

  ri_fifo #(
      .WIDTH ($bits(wsd_job_t) + 1),
      .DEPTH (FQ_D),
      .PARITY(1'b0)
  ) u_wjob_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_slice_push),
      .o_push_ready(o_wjob_ready),
      .i_push_data ({(^i_wjob) ^ inj_flip[1], i_wjob}),
      .o_pop_valid (wq_pop_valid),
      .i_pop_ready (wq_pop),
      .o_pop_data  (wq_word),
      .o_count     (o_wjob_count),
      .o_parity_err(q_perr_unused[1])
  );

  ri_fifo #(
      .WIDTH ($bits(vpp_job_t) + 1),
      .DEPTH (FQ_D),
      .PARITY(1'b0)
  ) u_vjob_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_vjob_push),
      .o_push_ready(o_vjob_ready),
      .i_push_data ({(^i_vjob) ^ inj_flip[2], i_vjob}),
      .o_pop_valid (vq_pop_valid),
      .i_pop_ready (vq_pop),
      .o_pop_data  (vq_word),
      .o_count     (vq_count),
      .o_parity_err(q_perr_unused[2])
  );

  // ------------------------------------------------------------ parity and injection
  // A bad head is held back (never handed out) and reported once; the abort's flush
  // removes it.
  assign o_fill = win_fill_t'(fq_word[$bits(win_fill_t)-1:0]);
  assign wq_head = wsd_job_t'(wq_word[$bits(wsd_job_t)-1:0]);
  assign o_vjob = vpp_job_t'(vq_word[$bits(vpp_job_t)-1:0]);
  assign q_bad = {
    vq_pop_valid && (^vq_word), wq_pop_valid && (^wq_word), fq_pop_valid && (^fq_word)
  };
  assign fq_perr = q_bad[0];
  assign wq_perr = q_bad[1];
  assign vq_perr = q_bad[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bad_seen_r <= '0;
    end else begin
      bad_seen_r <= bad_seen_r | q_bad;
    end
  end

  // The job FIFOs hold control fields only: both strobes, either flip.
  assign inj_wr = {
    i_vjob_push && o_vjob_ready, i_slice_push && o_wjob_ready, i_slice_push && o_fill_ready
  };
  assign inj_flip = inj_flip_data | inj_flip_ctrl;

  ri_fifo_inj #(
      .N   (NQ),
      .BASE(FID_CP_FILL)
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

  // ------------------------------------------------------------ hand-out
  // Bank barrier: group n may start when at most group n-1 is outstanding at the
  // post-processor (started - done <= 1), i.e. group n-2 on the same bank is drained.
  // The condition only becomes true while a head waits, so o_wjob_valid never drops.
  always_comb begin
    logic [7:0] outstanding;
    outstanding  = grp_started_r - vpp_done_r;
    barrier_ok   = !wq_head.pg_first || (outstanding <= 8'd1);
    o_wjob_valid = wq_pop_valid && !wq_perr && barrier_ok && !i_flush;
    wq_pop       = o_wjob_valid && i_wjob_ready;
    o_wjob       = wq_head;
  end

  // No job is handed out in the flush cycle: the consumers drop their work in that cycle.
  always_comb begin
    o_fill_valid = fq_pop_valid && !fq_perr && !i_flush;
    fq_pop       = o_fill_valid && i_fill_ready;
    o_vjob_valid = vq_pop_valid && !vq_perr && !i_flush && (!i_vjob_hold || vq_head_back);
    vq_pop       = o_vjob_valid && i_vjob_ready;
  end

  assign o_jobs_done = (o_fill_count == '0) && (o_wjob_count == '0) && (vq_count == '0) &&
                       (vjob_out_r == vpp_done_r);
  // A bad post-processor job head that belongs to the previous command is its error.
  assign o_par_err = |(q_bad & ~bad_seen_r &{!vq_head_back, 2'b11});
  assign o_par_err_back = q_bad[2] && !bad_seen_r[2] && vq_head_back;

  logic unused_perr;
  assign unused_perr = ^q_perr_unused;  // parity is kept outside the FIFOs

  // ------------------------------------------------------------ group and job counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (i_start && !i_cont)) begin
      grp_started_r <= '0;
      vjob_out_r    <= '0;
      vpp_done_r    <= '0;
    end else begin
      grp_started_r <= grp_started_r + 8'(wq_pop && wq_head.pg_first);
      vjob_out_r    <= vjob_out_r + 8'(vq_pop);
      vpp_done_r    <= vpp_done_r + 8'(i_vpp_done);
    end
  end

  // ------------------------------------------------------------ command overlap
  // At a start with i_cont every queued post-processor job is the previous command's (the
  // nest pushes nothing in NS_DRAIN); back_left counts those not yet handed out, so the
  // queue head belongs to the previous command while it is non-zero (or, in the start
  // cycle, while the queue holds a job).
  assign vq_head_back = i_vjob_hold && ((i_start && i_cont) ? (vq_count != '0) :
                                                              (back_left_r != '0));

  always_comb begin
    back_left_nxt = back_left_r;
    if (i_start && i_cont) begin
      back_left_nxt = vq_count - CW'(vq_pop);
    end else if (vq_pop && back_left_r != '0) begin
      back_left_nxt = back_left_r - CW'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      back_left_r <= '0;
    end else begin
      back_left_r <= back_left_nxt;
    end
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ));
  a_wjob_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wjob_valid && !i_wjob_ready |=> o_wjob_valid && $stable(
      o_wjob
  ));
  a_vjob_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_vjob_valid && !i_vjob_ready |=> o_vjob_valid && $stable(
      o_vjob
  ));
  a_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vjob_valid && i_vjob_hold |-> vq_head_back);
  a_back_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) back_left_r <= vq_count);
  a_done_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vpp_done |-> vpp_done_r != vjob_out_r);
  // Bank barrier bound; a pool command starts no group on a bank (no weight job).
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_compute |-> 8'(grp_started_r - vpp_done_r) <= 8'd2);
  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wjob_valid |-> o_wjob.br_lo <= o_wjob.br_hi && o_wjob.br_hi < o_wjob.br_cnt);
`endif

endmodule
