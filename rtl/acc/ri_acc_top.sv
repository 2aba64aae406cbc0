// ri_acc_top: segmented reduction network and accumulator buffer. Per lane the tagged
// products of a group reduce to four row sums, which read-modify-write the group's entry
// in its bank (two ping-pong banks of SECDED words with poison) with forwarding, so an
// entry updated in consecutive cycles is exact. Accepts one group per cycle, never stalls.
// Drain port: a request in cycle t returns the entry in cycle t + ACC_DRAIN_LAT.
// Sub-blocks: ri_acc_red (reduction, RED_LAT stages), ri_acc_rmw (read-modify-write
// pipeline, bank state, injection), ri_acc_mem (RAMs), ri_acc_drain (drain path).
// o_bank_full[b] rises the cycle after the write of the group marked pg_last for bank b
// and falls the cycle after i_bank_release of b. o_ce pulses once per corrected word read
// (at most one per cycle; corrections beyond that wait in a counter). o_err reports the
// first uncorrectable word of an entry read, one report per cycle; when both paths report
// in one cycle the drain report follows one cycle later. i_flush drops every group and
// drain in flight and returns both banks to the allocated state.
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
    output err_evt_t                             o_err,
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

  // ------------------------------------------------------------ reduction network
  logic                      red_valid;
  logic [R-1:0][L-1:0][31:0] red_sum;
  logic [R-1:0][L-1:0]       red_poison;
  logic                      red_busy;

  ri_acc_red #(
      .CFG(CFG)
  ) u_red (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_valid      (i_valid),
      .i_prod       (i_prod),
      .i_prod_poison(i_prod_poison),
      .i_slot_valid (i_slot_valid),
      .i_row        (i_row),
      .o_valid      (red_valid),
      .o_sum        (red_sum),
      .o_poison     (red_poison),
      .o_busy       (red_busy)
  );

  // ------------------------------------------------------------ read-modify-write
  logic                                              upd_re;
  logic                                              upd_bank;
  logic [     EW-1:0]                                upd_entry;
  logic [        1:0][R-1:0][     L-1:0][CODE_W-1:0] rdata;
  logic                                              we;
  logic                                              wbank;
  logic [     EW-1:0]                                wentry;
  logic [      R-1:0][L-1:0][CODE_W-1:0]             wdata;
  logic [        1:0][E-1:0]                         entry_valid;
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
      .i_flush          (i_flush),
      .i_inj_arm        (i_csr.inj_arm),
      .i_inj_every      (i_csr.inj_every),
      .i_inj_acc        (i_csr.inj_target == INJ_ACC),
      .i_inj_mask       (i_csr.inj_mask[CODE_W-1:0]),
      .i_valid          (i_valid),
      .i_marker         (i_grp.marker),
      .i_bank           (i_grp.bank),
      .i_entry          (i_grp.entry[EW-1:0]),
      .i_pg_last        (i_grp.pg_last),
      .i_dtype          (i_grp.dtype),
      .i_sum_valid      (red_valid),
      .i_sum            (red_sum),
      .i_sum_poison     (red_poison),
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
      .o_inj_done       (o_inj_done),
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
  // one report per cycle. Order: a report held from the previous cycle (the oldest)
  // first, then the update path, then the drain path; the first goes out, the next waits
  // in the pending register, which is therefore always sent in the following cycle. A
  // third report in one cycle (pending, update and drain together) is merged into the
  // pending one: the same class and source are reported in that cycle and the next, so
  // the error log's capture and MULTI and the command's status are unchanged; only its
  // address and detail are not kept. Address = bank * entries + entry; info = {syndrome
  // [15:8], word index r * NUM_LANES + p [7:0]}.
  err_evt_t upd_rpt;
  err_evt_t drn_rpt;
  err_evt_t err_nxt;
  err_evt_t err_r;
  err_evt_t pend_nxt;
  err_evt_t pend_r;
  logic     rpt_merge;

  always_comb begin
    upd_rpt       = '0;
    upd_rpt.valid = u_ue;
    upd_rpt.cls   = ERR_ACC_UE;
    upd_rpt.src   = SRC_ACC;
    upd_rpt.addr  = AXI_AW'({u_ue_bank, u_ue_entry});
    upd_rpt.info  = {16'h0, 8'(u_ue_syn), u_ue_idx};
    drn_rpt       = '0;
    drn_rpt.valid = d_ue;
    drn_rpt.cls   = ERR_ACC_UE;
    drn_rpt.src   = SRC_ACC;
    drn_rpt.addr  = AXI_AW'({d_ue_bank, d_ue_entry});
    drn_rpt.info  = {16'h0, 8'(d_ue_syn), d_ue_idx};
  end

  always_comb begin
    rpt_merge = 1'b0;
    if (pend_r.valid) begin
      err_nxt   = pend_r;
      pend_nxt  = u_ue ? upd_rpt : drn_rpt;
      rpt_merge = u_ue && d_ue;
    end else if (u_ue) begin
      err_nxt  = upd_rpt;
      pend_nxt = drn_rpt;
    end else begin
      err_nxt  = drn_rpt;
      pend_nxt = '0;
    end
  end

  // A flush does not clear the pending report: the word was read before the flush.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r  <= '0;
      pend_r <= '0;
    end else begin
      err_r  <= err_nxt;
      pend_r <= pend_nxt;
    end
  end
  assign o_err = err_r;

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
  assign o_ce   = (ce_pend_r != '0);

  assign o_idle = !(red_busy || rmw_busy || drn_busy);

  // ------------------------------------------------------------ parameter checks
  if (acc_entries(CFG) * ACC_BANKS_FIXED * NW * 4 != CFG.ACC_BYTES) begin : g_bad_size
    $error("ri_acc_top: accumulator capacity does not divide into whole entries");
  end
  if (CFG.ACC_BANKS != ACC_BANKS_FIXED) begin : g_bad_banks
    $error("ri_acc_top: the accumulator is built for two banks");
  end

`ifndef SYNTHESIS
  a_grp_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_valid == i_valid)
  else $error("ri_acc_top: group information and products misaligned");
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
    o_err.valid |-> (o_err.cls == ERR_ACC_UE))
  else $error("ri_acc_top: unexpected error class");
  // Pending report: sent in the cycle after it was held. An update-path report is sent or
  // held, never merged; a drain-path report likewise unless the pending register and the
  // update path both held one in its cycle.
  err_evt_t sva_upd_r;
  err_evt_t sva_drn_r;
  err_evt_t sva_pend_r;

  always_ff @(posedge i_clk) begin
    sva_upd_r  <= upd_rpt;
    sva_drn_r  <= rpt_merge ? '0 : drn_rpt;
    sva_pend_r <= pend_r;
  end

  a_pend_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_pend_r.valid |-> o_err == sva_pend_r)
  else $error("ri_acc_top: pending error report not sent in the next cycle");
  a_upd_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_upd_r.valid |-> (o_err == sva_upd_r) || (pend_r == sva_upd_r))
  else $error("ri_acc_top: update-path error report lost");
  a_drn_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_drn_r.valid |-> (o_err == sva_drn_r) || (pend_r == sva_drn_r))
  else $error("ri_acc_top: drain-path error report lost");
  c_both_paths :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ue && d_ue);
  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rpt_merge);
  a_ce_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_pend_r != '1)
  else $warning("ri_acc_top: corrected-error pulse counter saturated");
`endif

endmodule
