// ri_acc_top: reduction network and accumulator buffer. INT8: per lane the tagged products
// of a group reduce to four INT32 row sums; BF16: per lane each quad gives one binary32
// quad sum. Either read-modify-writes the group's entry in its bank (two ping-pong banks
// of SECDED words with poison) with forwarding, INT32 wrapping or FP32 fadd, so every
// update sees every earlier one. Accepts one group per cycle, never stalls.
// Drain port: a request in cycle t returns the entry in cycle t + ACC_DRAIN_LAT.
// Sub-blocks: ri_acc_red (INT8 reduction), ri_acc_bred (BF16 quad reduction), ri_acc_rmw
// (read-modify-write pipeline, bank state, injection), ri_acc_mem (RAMs), ri_acc_drain
// (drain path), ri_acc_errq (error report queue).
// o_bank_full[b] rises the cycle after the write of the group marked pg_last for bank b
// and falls the cycle after i_bank_release of b. o_ce pulses once per corrected word read
// (at most one per cycle; corrections beyond that wait in a counter). o_err reports the
// first uncorrectable word of an entry read, one report per cycle, queued when both paths
// report; o_err_drain marks a report of the drain path. i_flush drops every group and
// drain in flight and returns both banks to the allocated state. o_upd_idle: no group in
// the reduction networks or the read-modify-write pipeline and no report queued (the
// drain path may be busy), so every report of the groups so far has left on o_err.
module ri_acc_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned EW = acc_entry_w(CFG)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_en,          // clock-gate test enable
    // only the injection fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_t                                 i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    // products from the MAC array
    input  logic                                 i_valid,
    input  logic     [       S-1:0][L-1:0][31:0] i_prod,
    input  logic     [       S-1:0][L-1:0]       i_prod_poison,
    // aligned group information from the bitmap scheduler (buf_id and job_last serve the
    // activation window only)
    input  logic                                 i_grp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  grp_t                                 i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [       S-1:0]              i_slot_valid,
    input  logic     [       S-1:0][  1:0]       i_row,
    // bank status and release
    output logic     [         1:0]              o_bank_full,
    input  logic                                 i_bank_release,
    input  logic                                 i_bank_release_id,
    // drain port (post-processor)
    input  logic                                 i_drain_valid,
    input  logic                                 i_drain_bank,
    input  logic     [      EW-1:0]              i_drain_entry,
    output logic                                 o_drain_valid,
    output logic     [ACC_ROWS-1:0][L-1:0][31:0] o_drain_data,
    output logic     [ACC_ROWS-1:0][L-1:0]       o_drain_poison,
    // control and reliability
    input  logic                                 i_flush,
    output logic                                 o_idle,
    output logic                                 o_upd_idle,         // update path empty
    output err_evt_t                             o_err,
    output logic                                 o_err_drain,        // o_err from the drain path
    output logic                                 o_ce,
    output logic                                 o_inj_done
);

  localparam int unsigned R = ACC_ROWS;
  localparam int unsigned E = acc_entries(CFG);
  localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK;
  localparam int unsigned NW = R * L;
  localparam int unsigned CNT_W = $clog2(NW + 1);
  localparam int unsigned CE_W = 16;  // pending corrected-error pulses
  localparam int unsigned ACC_BANKS_FIXED = 2;
  localparam int unsigned ERRQ_DEPTH = 8;  // error reports queued
  localparam fifo_id_t ACC_FIFO_ERRQ = FID_ACC_ERRQ;  // internal FIFO ID of the report queue

  logic                      errq_inj_sel;
  logic                      rmw_inj_done;

  // ------------------------------------------------------------ reduction network
  logic                      red_valid;
  logic [R-1:0][L-1:0][31:0] red_sum;
  logic [R-1:0][L-1:0]       red_poison;
  logic                      red_busy;
  logic                      int_valid;  // INT8 group
  logic                      bf_valid;  // BF16 cycle (Sensor-hub: one product of a quad)

  // A group needs its products and its group information. After a flush the MAC array
  // (which has no flush) still delivers the products of groups the scheduler dropped:
  // without group information they are ignored, so no stale update reaches a bank.
  assign int_valid = i_valid && i_grp_valid && (i_grp.dtype == DT_INT8);
  assign bf_valid  = i_valid && i_grp_valid && (i_grp.dtype == DT_BF16);

  ri_acc_red #(
      .CFG(CFG)
  ) u_red (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_valid      (int_valid),
      .i_prod       (i_prod),
      .i_prod_poison(i_prod_poison),
      .i_slot_valid (i_slot_valid),
      .i_row        (i_row),
      .o_valid      (red_valid),
      .o_sum        (red_sum),
      .o_poison     (red_poison),
      .o_busy       (red_busy)
  );

  // ------------------------------------------------------------ BF16 quad reduction
  logic                      bf_grp;
  logic [R-1:0]              bf_rmask;
  logic                      fred_valid;
  logic [R-1:0][L-1:0][31:0] fred_sum;
  logic [R-1:0][L-1:0]       fred_poison;
  logic                      fred_busy;

  ri_acc_bred #(
      .CFG(CFG)
  ) u_bred (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_valid      (bf_valid),
      .i_marker     (i_grp.marker),
      .i_bpos       (i_grp.bpos),
      .i_qlast      (i_grp.qlast),
      .i_prod       (i_prod),
      .i_prod_poison(i_prod_poison),
      .i_slot_valid (i_slot_valid),
      .i_row        (i_row),
      .o_grp        (bf_grp),
      .o_rmask      (bf_rmask),
      .o_valid      (fred_valid),
      .o_sum        (fred_sum),
      .o_poison     (fred_poison),
      .o_busy       (fred_busy)
  );

  // ------------------------------------------------------------ read-modify-write
  logic                                              upd_re;
  logic                                              upd_bank;
  logic [     EW-1:0]                                upd_entry;
  logic [        1:0][R-1:0][     L-1:0][CODE_W-1:0] rdata;
  logic [      R-1:0]                                we;
  logic                                              wbank;
  logic [     EW-1:0]                                wentry;
  logic [      R-1:0][L-1:0][CODE_W-1:0]             wdata;
  logic [        1:0][E-1:0][     R-1:0]             entry_valid;
  logic [  CNT_W-1:0]                                u_ce_cnt;
  logic                                              u_ue;
  logic [        7:0]                                u_ue_idx;
  logic [ACC_CHK-1:0]                                u_ue_syn;
  logic                                              u_ue_bank;
  logic [     EW-1:0]                                u_ue_entry;
  logic                                              rmw_busy;

  ri_acc_rmw #(
      .CFG(CFG)
  ) u_rmw (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_flush          (i_flush),
      .i_inj_arm        (i_csr.inj_arm),
      .i_inj_every      (i_csr.inj_every),
      .i_inj_acc        (i_csr.inj_target == INJ_ACC),
      .i_inj_mask       (i_csr.inj_mask[CODE_W-1:0]),
      .i_valid          (int_valid || bf_grp),
      .i_marker         (i_grp.marker),
      .i_bank           (i_grp.bank),
      .i_entry          (i_grp.entry[EW-1:0]),
      .i_pg_last        (i_grp.pg_last),
      .i_dtype          (i_grp.dtype),
      .i_rmask          (bf_rmask),
      .i_sum_valid      (red_valid),
      .i_sum            (red_sum),
      .i_sum_poison     (red_poison),
      .i_fsum_valid     (fred_valid),
      .i_fsum           (fred_sum),
      .i_fsum_poison    (fred_poison),
      .o_upd_re         (upd_re),
      .o_upd_bank       (upd_bank),
      .o_upd_entry      (upd_entry),
      .i_rdata          (rdata),
      .o_we             (we),
      .o_wbank          (wbank),
      .o_wentry         (wentry),
      .o_wdata          (wdata),
      .o_entry_valid    (entry_valid),
      .o_bank_full      (o_bank_full),
      .i_bank_release   (i_bank_release),
      .i_bank_release_id(i_bank_release_id),
      .o_ce_cnt         (u_ce_cnt),
      .o_ue             (u_ue),
      .o_ue_idx         (u_ue_idx),
      .o_ue_syn         (u_ue_syn),
      .o_ue_bank        (u_ue_bank),
      .o_ue_entry       (u_ue_entry),
      .o_inj_done       (rmw_inj_done),
      .o_busy           (rmw_busy)
  );

  // ------------------------------------------------------------ storage
  logic          drn_re;
  logic          drn_bank;
  logic [EW-1:0] drn_entry;

  ri_acc_mem #(
      .CFG(CFG)
  ) u_mem (
      .i_clk      (i_clk),
      .i_upd_re   (upd_re),
      .i_upd_bank (upd_bank),
      .i_upd_entry(upd_entry),
      .i_drn_re   (drn_re),
      .i_drn_bank (drn_bank),
      .i_drn_entry(drn_entry),
      .o_rdata    (rdata),
      .i_we       (we),
      .i_wbank    (wbank),
      .i_wentry   (wentry),
      .i_wdata    (wdata)
  );

  // ------------------------------------------------------------ drain port
  logic [  CNT_W-1:0] d_ce_cnt;
  logic               d_ue;
  logic [        7:0] d_ue_idx;
  logic [ACC_CHK-1:0] d_ue_syn;
  logic               d_ue_bank;
  logic [     EW-1:0] d_ue_entry;
  logic               drn_busy;

  ri_acc_drain #(
      .CFG(CFG)
  ) u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_flush       (i_flush),
      .i_drain_valid (i_drain_valid),
      .i_drain_bank  (i_drain_bank),
      .i_drain_entry (i_drain_entry),
      .i_entry_valid (entry_valid),
      .o_re          (drn_re),
      .o_rbank       (drn_bank),
      .o_rentry      (drn_entry),
      .i_rdata       (rdata),
      .o_drain_valid (o_drain_valid),
      .o_drain_data  (o_drain_data),
      .o_drain_poison(o_drain_poison),
      .o_ce_cnt      (d_ce_cnt),
      .o_ue          (d_ue),
      .o_ue_idx      (d_ue_idx),
      .o_ue_syn      (d_ue_syn),
      .o_ue_bank     (d_ue_bank),
      .o_ue_entry    (d_ue_entry),
      .o_busy        (drn_busy)
  );

  // ------------------------------------------------------------ error report
  // Both read paths can find an uncorrectable word in the same cycle, but o_err carries
  // one report per cycle: the report queue (ri_acc_errq) sends the oldest first and keeps
  // the others, with a lost flag if it ever overflows.
  logic errq_busy;
  logic errq_inj_done;

  ri_acc_errq #(
      .CFG  (CFG),
      .DEPTH(ERRQ_DEPTH)
  ) u_errq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inj_arm  (i_csr.inj_arm),
      .i_inj_every(i_csr.inj_every),
      .i_inj_sel  (errq_inj_sel),
      .o_inj_done (errq_inj_done),
      .i_upd_v    (u_ue),
      .i_upd_bank (u_ue_bank),
      .i_upd_entry(u_ue_entry),
      .i_upd_syn  (u_ue_syn),
      .i_upd_idx  (u_ue_idx),
      .i_drn_v    (d_ue),
      .i_drn_bank (d_ue_bank),
      .i_drn_entry(d_ue_entry),
      .i_drn_syn  (d_ue_syn),
      .i_drn_idx  (d_ue_idx),
      .o_err      (o_err),
      .o_err_drain(o_err_drain),
      .o_busy     (errq_busy)
  );

  assign errq_inj_sel = (i_csr.inj_target == INJ_FIFO) && (inj_fifo_id(
      i_csr.inj_mask
  ) == ACC_FIFO_ERRQ);
  assign o_inj_done = rmw_inj_done || errq_inj_done;

  // ------------------------------------------------------------ corrected-error pulses
  logic [CE_W-1:0] ce_pend_r;
  logic [  CE_W:0] ce_sum;
  logic [CE_W-1:0] ce_pend_nxt;

  always_comb begin
    ce_sum = (CE_W + 1)'(ce_pend_r) + (CE_W + 1)'(u_ce_cnt) + (CE_W + 1)'(d_ce_cnt)
           - (CE_W + 1)'(ce_pend_r != '0);
    ce_pend_nxt = ce_sum[CE_W] ? '1 : ce_sum[CE_W-1:0];  // saturate
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_pend_r <= '0;
    end else begin
      ce_pend_r <= ce_pend_nxt;
    end
  end
  assign o_ce       = (ce_pend_r != '0);

  assign o_idle     = !(red_busy || fred_busy || rmw_busy || drn_busy || errq_busy);
  assign o_upd_idle = !(red_busy || fred_busy || rmw_busy || errq_busy);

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
  a_ce_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_pend_r != '1)
  else $warning("ri_acc_top: corrected-error pulse counter saturated");
`endif

endmodule
