// ri_acc_top: reduction network and accumulator buffer. INT8: per lane the tagged products
// of a group reduce to four INT32 row sums; BF16: per lane each quad gives one binary32
// quad sum. Either read-modify-writes the group's entry in its bank (two ping-pong banks
// of SECDED words with poison) with forwarding, so every update sees every earlier one;
// INT4 layers keep group partials and running sums, folded at gend groups (smul, fadd).
// Accepts one group per cycle. Drain port: a request in cycle t returns the entry in cycle
// t + ACC_DRAIN_LAT. Sub-blocks: ri_acc_ctl (stage-0 group, RAM read, row valid bits,
// bank full flags), one ri_acc_lane per pixel lane (reduction, read-modify-write, INT4
// fold, injection, drain path of that lane's words), ri_acc_mem (RAMs), ri_acc_errq
// (error report queue); the lowest uncorrectable word and the corrected count are merged
// here. o_bank_full[b] rises the cycle after the write of the group marked pg_last for
// bank b and falls the cycle after i_bank_release of b. o_ce pulses once per corrected
// word read (at most one per cycle; the rest wait in a counter). o_err reports the first
// uncorrectable word of an entry read, one per cycle, queued when several paths report;
// o_err_drain marks a drain-path report. The queue's hold (errq_hold) needs the group
// issuer to stop: no product may enter once it was high in each of the ERRQ_HOLD_LAT
// cycles before (a_hold_obeyed). i_flush drops every group and drain in flight and returns
// both banks to the allocated state. o_upd_idle: no group in the reduction networks or
// the read-modify-write pipeline and no report queued (the drain path may be busy).
module ri_acc_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned EW = acc_entry_w(CFG),
    localparam int unsigned HW = EW - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    // only the injection fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_t i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    // products from the MAC array
    input logic i_valid,
    input logic [S-1:0][L-1:0][31:0] i_prod,
    input logic [S-1:0][L-1:0] i_prod_poison,
    // aligned group information from the bitmap scheduler (buf_id and job_last serve the
    // activation window only)
    input logic i_grp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input grp_t i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [S-1:0] i_slot_valid,
    input logic [S-1:0][1:0] i_row,
    // bank status and release
    output logic [1:0] o_bank_full,
    input logic i_bank_release,
    input logic i_bank_release_id,
    // drain port (post-processor)
    input logic i_drain_valid,
    input logic i_drain_bank,
    input logic [EW-1:0] i_drain_entry,
    output logic o_drain_valid,
    output logic [ACC_ROWS-1:0][L-1:0][31:0] o_drain_data,
    output logic [ACC_ROWS-1:0][L-1:0] o_drain_poison,
    // control and reliability
    input logic i_flush,
    output logic o_idle,
    output logic o_upd_idle,  // update path empty
    output err_evt_t o_err,
    output logic o_err_drain,  // o_err from the drain path
    output logic o_err_hold,  // report queue lacks room: no issue
    output logic o_ce,
    output logic o_inj_done
);

  localparam int unsigned R = ACC_ROWS;
  localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK;
  localparam int unsigned NW = R * L;
  localparam int unsigned CNT_W = $clog2(NW + 1);
  localparam int unsigned LCNT_W = $clog2(R + 1);  // corrected words of one lane slice
  localparam int unsigned CE_W = 16;  // pending corrected-error pulses
  localparam int unsigned ACC_BANKS_FIXED = 2;
  localparam int unsigned ERRQ_DEPTH = 32;  // error reports queued
  localparam int unsigned ERRQ_HOLD_LAT = 6;  // issuer's reaction to the queue's hold
  localparam fifo_id_t ACC_FIFO_ERRQ = FID_ACC_ERRQ;  // internal FIFO ID of the report queue

  logic errq_inj_sel;

  // A group needs its products and its group information. After a flush the MAC array
  // (which has no flush) still delivers the products of groups the scheduler dropped:
  // without group information they are ignored, so no stale update reaches a bank.
  // An FP8 group (grp.fp8 with DT_INT8) takes the BF16 path: quad sums and binary32
  // accumulation, with its own slot mapping in the quad reduction.
  logic int_valid;  // INT8 group
  logic bf_valid;  // BF16 or FP8 cycle (Sensor-hub: one product or one half of a quad)

  assign int_valid = i_valid && i_grp_valid && (i_grp.dtype == DT_INT8) && !i_grp.fp8;
  assign bf_valid  = i_valid && i_grp_valid && ((i_grp.dtype == DT_BF16) || i_grp.fp8);

  // ------------------------------------------------------------ control
  logic                  s0_vld;
  logic                  s0_upd;
  logic                  s0_bank;
  logic [EW-1:0]         s0_entry;
  logic                  s0_pg_last;
  logic                  s0_fp;
  logic                  s0_int4;
  logic                  s0_gend;
  logic [ R-1:0]         s0_rmask;
  logic [ R-1:0]         s0_ev;
  logic [ R-1:0]         drn_ev;
  logic                  upd_re;
  logic                  upd_bank;
  logic [EW-1:0]         upd_entry;
  logic [ L-1:0][ R-1:0] we;  // per lane slice; slice 0 addresses the RAMs
  logic [ L-1:0]         wbank;
  logic [ L-1:0][EW-1:0] wentry;
  logic [ L-1:0]         wfull;
  logic [ L-1:0]         wclr;
  logic [ L-1:0][ R-1:0] swe;
  logic [ L-1:0]         sbank;
  logic [ L-1:0][HW-1:0] sentry;
  logic [ L-1:0]         sfull;
  logic                  sum_re;
  logic                  sum_bank;
  logic [HW-1:0]         sum_entry;
  logic [ R-1:0][  15:0] s5_scale;
  logic                  s5_scp;
  logic [ R-1:0]         s5_sev;
  logic [EW-1:0]         drn_entry;  // physical
  logic                  ctl_busy;

  ri_acc_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_flush          (i_flush),
      .i_int_valid      (int_valid),
      .i_bf_valid       (bf_valid),
      .i_grp            (i_grp),
      .i_slot_valid     (i_slot_valid),
      .i_row            (i_row),
      .o_s0_vld         (s0_vld),
      .o_s0_upd         (s0_upd),
      .o_s0_bank        (s0_bank),
      .o_s0_entry       (s0_entry),
      .o_s0_pg_last     (s0_pg_last),
      .o_s0_fp          (s0_fp),
      .o_s0_int4        (s0_int4),
      .o_s0_gend        (s0_gend),
      .o_s0_rmask       (s0_rmask),
      .o_s0_ev          (s0_ev),
      .o_upd_re         (upd_re),
      .o_upd_bank       (upd_bank),
      .o_upd_entry      (upd_entry),
      .o_sum_re         (sum_re),
      .o_sum_bank       (sum_bank),
      .o_sum_entry      (sum_entry),
      .o_s5_scale       (s5_scale),
      .o_s5_scp         (s5_scp),
      .o_s5_sev         (s5_sev),
      .i_we             (we[0]),
      .i_wclr           (wclr[0]),
      .i_wbank          (wbank[0]),
      .i_wentry         (wentry[0]),
      .i_wfull          (wfull[0]),
      .i_swe            (swe[0]),
      .i_sbank          (sbank[0]),
      .i_sentry         (sentry[0]),
      .i_sfull          (sfull[0]),
      .o_bank_full      (o_bank_full),
      .i_bank_release   (i_bank_release),
      .i_bank_release_id(i_bank_release_id),
      .i_drain_valid    (i_drain_valid),
      .i_drain_bank     (i_drain_bank),
      .i_drain_entry    (i_drain_entry),
      .o_drn_entry      (drn_entry),
      .o_drn_ev         (drn_ev),
      .o_busy           (ctl_busy)
  );

  // ------------------------------------------------------------ lane slices
  logic [  1:0][        1:0][     R-1:0][L-1:0][CODE_W-1:0] rdata;
  logic [R-1:0][      L-1:0][CODE_W-1:0]                    wdata;
  logic [R-1:0][      L-1:0][CODE_W-1:0]                    swdata;
  logic [L-1:0][ LCNT_W-1:0]                                s_ce_l;
  logic [L-1:0]                                             s_ue_l;
  logic [L-1:0][        1:0]                                s_row_l;
  logic [L-1:0][ACC_CHK-1:0]                                s_syn_l;
  logic [L-1:0]                                             s_bank_l;
  logic [L-1:0][     EW-1:0]                                s_entry_l;
  logic [L-1:0][ LCNT_W-1:0]                                u_ce_l;
  logic [L-1:0]                                             u_ue_l;
  logic [L-1:0][        1:0]                                u_row_l;
  logic [L-1:0][ACC_CHK-1:0]                                u_syn_l;
  logic [L-1:0]                                             u_bank_l;
  logic [L-1:0][     EW-1:0]                                u_entry_l;
  logic [L-1:0][ LCNT_W-1:0]                                d_ce_l;
  logic [L-1:0]                                             d_ue_l;
  logic [L-1:0][        1:0]                                d_row_l;
  logic [L-1:0][ACC_CHK-1:0]                                d_syn_l;
  logic [L-1:0]                                             d_bank_l;
  logic [L-1:0][     EW-1:0]                                d_entry_l;
  logic [L-1:0]                                             drn_valid_l;
  logic [L-1:0]                                             inj_done_l;
  logic [L-1:0]                                             upd_busy_l;
  logic [L-1:0]                                             drn_busy_l;

  for (genvar p = 0; p < L; p++) begin : g_lane
    logic [S-1:0][      31:0]                    prod;
    logic [S-1:0]                                prod_poison;
    logic [  1:0][       1:0][R-1:0][CODE_W-1:0] l_rdata;
    logic [R-1:0][CODE_W-1:0]                    l_wdata;
    logic [R-1:0][CODE_W-1:0]                    l_swdata;
    logic [R-1:0][      31:0]                    l_drain_data;
    logic [R-1:0]                                l_drain_poison;

    always_comb begin
      for (int unsigned s = 0; s < S; s++) begin
        prod[s]        = i_prod[s][p];
        prod_poison[s] = i_prod_poison[s][p];
      end
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned r = 0; r < R; r++) begin
            l_rdata[b][h][r] = rdata[b][h][r][p];
          end
        end
      end
      for (int unsigned r = 0; r < R; r++) begin
        wdata[r][p]          = l_wdata[r];
        swdata[r][p]         = l_swdata[r];
        o_drain_data[r][p]   = l_drain_data[r];
        o_drain_poison[r][p] = l_drain_poison[r];
      end
    end

    ri_acc_lane #(
        .CFG(CFG)
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_test_en        (i_test_en),
        .i_flush          (i_flush),
        .i_inj_arm        (i_csr.inj_arm),
        .i_inj_every      (i_csr.inj_every),
        .i_inj_acc        ((p == 0) && (i_csr.inj_target == INJ_ACC)),
        .i_inj_mask       (i_csr.inj_mask[CODE_W-1:0]),
        .i_int_valid      (int_valid),
        .i_bf_valid       (bf_valid),
        .i_grp            (i_grp),
        .i_prod           (prod),
        .i_prod_poison    (prod_poison),
        .i_slot_valid     (i_slot_valid),
        .i_row            (i_row),
        .i_s0_vld         (s0_vld),
        .i_s0_upd         (s0_upd),
        .i_s0_bank        (s0_bank),
        .i_s0_entry       (s0_entry),
        .i_s0_pg_last     (s0_pg_last),
        .i_s0_fp          (s0_fp),
        .i_s0_int4        (s0_int4),
        .i_s0_gend        (s0_gend),
        .i_s0_rmask       (s0_rmask),
        .i_s0_ev          (s0_ev),
        .i_s5_scale       (s5_scale),
        .i_s5_scp         (s5_scp),
        .i_s5_sev         (s5_sev),
        .i_rdata          (l_rdata),
        .o_we             (we[p]),
        .o_wclr           (wclr[p]),
        .o_wbank          (wbank[p]),
        .o_wentry         (wentry[p]),
        .o_wfull          (wfull[p]),
        .o_wdata          (l_wdata),
        .o_swe            (swe[p]),
        .o_sbank          (sbank[p]),
        .o_sentry         (sentry[p]),
        .o_swdata         (l_swdata),
        .o_sfull          (sfull[p]),
        .i_bank_release   (i_bank_release),
        .i_bank_release_id(i_bank_release_id),
        .i_drain_valid    (i_drain_valid),
        .i_drain_bank     (i_drain_bank),
        .i_drain_entry    (drn_entry),
        .i_drn_ev         (drn_ev),
        .o_drain_valid    (drn_valid_l[p]),
        .o_drain_data     (l_drain_data),
        .o_drain_poison   (l_drain_poison),
        .o_u_ce_cnt       (u_ce_l[p]),
        .o_u_ue           (u_ue_l[p]),
        .o_u_ue_row       (u_row_l[p]),
        .o_u_ue_syn       (u_syn_l[p]),
        .o_u_ue_bank      (u_bank_l[p]),
        .o_u_ue_entry     (u_entry_l[p]),
        .o_s_ce_cnt       (s_ce_l[p]),
        .o_s_ue           (s_ue_l[p]),
        .o_s_ue_row       (s_row_l[p]),
        .o_s_ue_syn       (s_syn_l[p]),
        .o_s_ue_bank      (s_bank_l[p]),
        .o_s_ue_entry     (s_entry_l[p]),
        .o_d_ce_cnt       (d_ce_l[p]),
        .o_d_ue           (d_ue_l[p]),
        .o_d_ue_row       (d_row_l[p]),
        .o_d_ue_syn       (d_syn_l[p]),
        .o_d_ue_bank      (d_bank_l[p]),
        .o_d_ue_entry     (d_entry_l[p]),
        .o_inj_done       (inj_done_l[p]),
        .o_upd_busy       (upd_busy_l[p]),
        .o_drn_busy       (drn_busy_l[p])
    );
  end

  // Every slice runs the same group pipeline and drain stages: slice 0's write address,
  // drain valid and busy flags stand for all (the others are unused; asserted equal).
  assign o_drain_valid = drn_valid_l[0];

  // ------------------------------------------------------------ storage
  ri_acc_mem #(
      .CFG(CFG)
  ) u_mem (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upd_re   (upd_re),
      .i_upd_bank (upd_bank),
      .i_upd_entry(upd_entry),
      .i_sum_re   (sum_re),
      .i_sum_bank (sum_bank),
      .i_sum_entry(sum_entry),
      .i_drn_re   (i_drain_valid),
      .i_drn_bank (i_drain_bank),
      .i_drn_entry(drn_entry),
      .o_rdata    (rdata),
      .i_we       (we[0]),
      .i_wbank    (wbank[0]),
      .i_wentry   (wentry[0]),
      .i_wdata    (wdata),
      .i_swe      (swe[0]),
      .i_sbank    (sbank[0]),
      .i_sentry   (sentry[0]),
      .i_swdata   (swdata)
  );

  // ------------------------------------------------------------ read error summaries
  // The lowest-numbered uncorrectable word of an entry (word r * L + p) is, over the
  // lanes, the lowest of each slice's lowest uncorrectable row; the corrected words are
  // the sum of the slices' counts.
  logic [  CNT_W-1:0] u_ce_cnt;
  logic               u_ue;
  logic [        7:0] u_ue_idx;
  logic [ACC_CHK-1:0] u_ue_syn;
  logic [  CNT_W-1:0] s_ce_cnt;
  logic               s_ue;
  logic [        7:0] s_ue_idx;
  logic [ACC_CHK-1:0] s_ue_syn;
  logic [  CNT_W-1:0] d_ce_cnt;
  logic               d_ue;
  logic [        7:0] d_ue_idx;
  logic [ACC_CHK-1:0] d_ue_syn;

  always_comb begin
    u_ce_cnt = '0;
    s_ce_cnt = '0;
    d_ce_cnt = '0;
    for (int unsigned p = 0; p < L; p++) begin
      u_ce_cnt = u_ce_cnt + CNT_W'(u_ce_l[p]);
      s_ce_cnt = s_ce_cnt + CNT_W'(s_ce_l[p]);
      d_ce_cnt = d_ce_cnt + CNT_W'(d_ce_l[p]);
    end
  end

  always_comb begin
    u_ue     = 1'b0;
    u_ue_idx = '0;
    u_ue_syn = '0;
    s_ue     = 1'b0;
    s_ue_idx = '0;
    s_ue_syn = '0;
    d_ue     = 1'b0;
    d_ue_idx = '0;
    d_ue_syn = '0;
    for (int r = R - 1; r >= 0; r--) begin
      for (int p = L - 1; p >= 0; p--) begin
        if (u_ue_l[p] && (32'(u_row_l[p]) == r)) begin
          u_ue     = 1'b1;
          u_ue_idx = 8'(r * L + p);
          u_ue_syn = u_syn_l[p];
        end
        if (s_ue_l[p] && (32'(s_row_l[p]) == r)) begin
          s_ue     = 1'b1;
          s_ue_idx = 8'(r * L + p);
          s_ue_syn = s_syn_l[p];
        end
        if (d_ue_l[p] && (32'(d_row_l[p]) == r)) begin
          d_ue     = 1'b1;
          d_ue_idx = 8'(r * L + p);
          d_ue_syn = d_syn_l[p];
        end
      end
    end
  end

  // ------------------------------------------------------------ error report
  // Both read paths can find an uncorrectable word in the same cycle, but o_err carries
  // one report per cycle: the report queue (ri_acc_errq) sends the oldest first and keeps
  // the others, with a lost flag if it ever overflows.
  logic errq_busy;
  logic errq_inj_done;
  logic errq_hold;  // the report queue lacks room: the issue of groups must stop

  ri_acc_errq #(
      .CFG     (CFG),
      .DEPTH   (ERRQ_DEPTH),
      .HOLD_LAT(ERRQ_HOLD_LAT)
  ) u_errq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inj_arm  (i_csr.inj_arm),
      .i_inj_every(i_csr.inj_every),
      .i_inj_sel  (errq_inj_sel),
      .o_inj_done (errq_inj_done),
      .i_upd_v    (u_ue),
      .i_upd_bank (u_bank_l[0]),
      .i_upd_entry(u_entry_l[0]),
      .i_upd_syn  (u_ue_syn),
      .i_upd_idx  (u_ue_idx),
      .i_sum_v    (s_ue),
      .i_sum_bank (s_bank_l[0]),
      .i_sum_entry(s_entry_l[0]),
      .i_sum_syn  (s_ue_syn),
      .i_sum_idx  (s_ue_idx),
      .i_drn_v    (d_ue),
      .i_drn_bank (d_bank_l[0]),
      .i_drn_entry(d_entry_l[0]),
      .i_drn_syn  (d_ue_syn),
      .i_drn_idx  (d_ue_idx),
      .o_err      (o_err),
      .o_err_drain(o_err_drain),
      .o_hold     (errq_hold),
      .o_busy     (errq_busy)
  );

  assign o_err_hold = errq_hold;

  assign errq_inj_sel = (i_csr.inj_target == INJ_FIFO) && (inj_fifo_id(
      i_csr.inj_mask
  ) == ACC_FIFO_ERRQ);
  assign o_inj_done = inj_done_l[0] || errq_inj_done;

  // ------------------------------------------------------------ corrected-error pulses
  logic [CE_W-1:0] ce_pend_r;
  logic [CE_W+1:0] ce_sum;
  logic [CE_W-1:0] ce_pend_nxt;

  always_comb begin
    ce_sum = (CE_W + 2)'(ce_pend_r) + (CE_W + 2)'(u_ce_cnt) + (CE_W + 2)'(s_ce_cnt)
           + (CE_W + 2)'(d_ce_cnt) - (CE_W + 2)'(ce_pend_r != '0);
    ce_pend_nxt = (ce_sum[CE_W+1:CE_W] != '0) ? '1 : ce_sum[CE_W-1:0];  // saturate
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_pend_r <= '0;
    end else begin
      ce_pend_r <= ce_pend_nxt;
    end
  end
  assign o_ce       = (ce_pend_r != '0);

  assign o_idle     = !(ctl_busy || upd_busy_l[0] || drn_busy_l[0] || errq_busy);
  assign o_upd_idle = !(ctl_busy || upd_busy_l[0] || errq_busy);

  // ------------------------------------------------------------ parameter checks
  if (acc_entries(CFG) * ACC_BANKS_FIXED * NW * 4 != CFG.ACC_BYTES) begin : g_bad_size
    $error("ri_acc_top: accumulator capacity does not divide into whole entries");
  end
  if (CFG.ACC_BANKS != ACC_BANKS_FIXED) begin : g_bad_banks
    $error("ri_acc_top: the accumulator is built for two banks");
  end

`ifndef SYNTHESIS
  // Group information always comes with its products; products come without it only in
  // the MAC_LAT + AWIN_SEL_LAT cycles after a flush.
  logic [AWIN_SEL_LAT+MAC_LAT-1:0] flush_q;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_q <= '0;
    else flush_q <= {flush_q[AWIN_SEL_LAT+MAC_LAT-2:0], i_flush};
  end
  a_grp_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_valid |-> i_valid)
  else $error("ri_acc_top: group information without products");
  a_prod_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || (flush_q != '0))
    i_valid |-> i_grp_valid)
  else $error("ri_acc_top: products without group information");
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_release |-> o_bank_full[i_bank_release_id])
  else $error("ri_acc_top: release of bank %0d, which is not full", i_bank_release_id);
  a_drain_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain_valid |-> o_bank_full[i_drain_bank])
  else $error("ri_acc_top: drain of bank %0d, which is not full", i_drain_bank);
  a_drain_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_bank_release && i_drain_valid) |-> (i_drain_bank != i_bank_release_id))
  else $error("ri_acc_top: drain and release of the same bank in one cycle");
  a_err_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> (o_err.cls == ERR_ACC_UE || o_err.cls == ERR_FIFO_CTRL))
  else $error("ri_acc_top: unexpected error class");
  // The lane slices run one group pipeline and one drain pipeline: slice 0 stands for all.
  for (genvar p = 1; p < L; p++) begin : g_a_lane
    a_lane_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (we[p] == we[0]) && (wfull[p] == wfull[0]) && (drn_valid_l[p] == drn_valid_l[0]) &&
      (wclr[p] == wclr[0]) && (swe[p] == swe[0]) && (sfull[p] == sfull[0]) &&
      ((swe[0] == '0) || (sbank[p] == sbank[0] && sentry[p] == sentry[0])) &&
      (upd_busy_l[p] == upd_busy_l[0]) && (drn_busy_l[p] == drn_busy_l[0]) &&
      ((we[0] == '0) || (wbank[p] == wbank[0] && wentry[p] == wentry[0])) && !inj_done_l[p])
    else $error("ri_acc_top: lane slice %0d out of step with slice 0", p);
    a_lane_ue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!u_ue_l[p] || (u_bank_l[p] == u_bank_l[0] && u_entry_l[p] == u_entry_l[0])) &&
      (!s_ue_l[p] || (s_bank_l[p] == s_bank_l[0] && s_entry_l[p] == s_entry_l[0])) &&
      (!d_ue_l[p] || (d_bank_l[p] == d_bank_l[0] && d_entry_l[p] == d_entry_l[0])))
    else $error("ri_acc_top: lane slice %0d reports another entry than slice 0", p);
  end
  // Hold contract of the report queue: no product enters once the hold was high in each of
  // the ERRQ_HOLD_LAT cycles before (the queue's depth covers the groups in flight).
  logic [ERRQ_HOLD_LAT-1:0] hold_q;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_q <= '0;
    else hold_q <= {hold_q[ERRQ_HOLD_LAT-2:0], errq_hold};
  end
  a_hold_obeyed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_valid |-> (hold_q != '1))
  else $error("ri_acc_top: a group entered with the report queue's hold up");
  a_ce_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_pend_r != '1)
  else $warning("ri_acc_top: corrected-error pulse counter saturated");
`endif

endmodule
