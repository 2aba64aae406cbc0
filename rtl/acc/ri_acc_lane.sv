// ri_acc_lane: one lane slice of the accumulator: the datapath of one pixel lane for every
// row of the entry. INT8 reduction (ri_acc_red), BF16 quad reduction (ri_acc_bred),
// read-modify-write pipeline with forwarding, FP32 accumulate adders, SECDED and
// injection (ri_acc_rmw), the INT4 group-end fold (ri_acc_fold: smul, sum
// read-modify-write) and the drain path (ri_acc_drain), all built for a configuration of
// one lane (lane_cfg) with the accumulator's entries, slots and banks. Every slice is the
// same module with the same parameters; the accumulator control (ri_acc_ctl) gives them
// one stage-0 group, the RAM reads and the looked-up row valid bits, and the write-stage
// addresses, row enables and full strobes of slice 0 stand for all of them. i_inj_acc is
// high for the slice that holds word 0 (row 0, lane 0) only.
// Latency: that of ri_acc_rmw (write WI or WF + PRE cycles after the port cycle), of
// ri_acc_fold (sum write 10, W4A16 12) and of ri_acc_drain (ACC_DRAIN_LAT); error
// summaries at the decode stages, of the drain path one cycle before the response.
module ri_acc_lane
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned S      = CFG.NUM_SLOTS,
    localparam int unsigned R      = ACC_ROWS,
    localparam int unsigned EW     = acc_entry_w(CFG),
    localparam int unsigned HW     = EW - 1,
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned CNT_W  = $clog2(R + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    input logic i_flush,
    // register fields: error injection
    input logic i_inj_arm,
    input logic i_inj_every,
    input logic i_inj_acc,  // INJ_ACC, slice of word 0
    input logic [CODE_W-1:0] i_inj_mask,
    // products of this lane and the group information in their port cycle
    input logic i_int_valid,  // INT8 group
    input logic i_bf_valid,  // BF16 or FP8 cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input grp_t i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [S-1:0][31:0] i_prod,
    input logic [S-1:0] i_prod_poison,
    input logic [S-1:0] i_slot_valid,
    input logic [S-1:0][1:0] i_row,
    // group at stage 0 (ri_acc_ctl)
    input logic i_s0_vld,
    input logic i_s0_upd,
    input logic i_s0_bank,
    input logic [EW-1:0] i_s0_entry,
    input logic i_s0_pg_last,
    input logic i_s0_fp,
    input logic i_s0_int4,
    input logic i_s0_gend,
    input logic [R-1:0] i_s0_rmask,
    input logic [R-1:0] i_s0_ev,
    // INT4 fold at stage 5 (ri_acc_ctl): scale record and sum valid bits
    input logic [R-1:0][15:0] i_s5_scale,
    input logic i_s5_scp,
    input logic [R-1:0] i_s5_sev,
    // storage: this lane's words of both banks and halves, one cycle after the read
    input logic [1:0][1:0][R-1:0][CODE_W-1:0] i_rdata,
    output logic [R-1:0] o_we,
    output logic o_wclr,
    output logic o_wbank,
    output logic [EW-1:0] o_wentry,
    output logic o_wfull,
    output logic [R-1:0][CODE_W-1:0] o_wdata,
    output logic [R-1:0] o_swe,
    output logic o_sbank,
    output logic [HW-1:0] o_sentry,
    output logic [R-1:0][CODE_W-1:0] o_swdata,
    output logic o_sfull,
    // bank release (assertions only)
    input logic i_bank_release,
    input logic i_bank_release_id,
    // drain request (cycle t) and response (cycle t + ACC_DRAIN_LAT)
    input logic i_drain_valid,
    input logic i_drain_bank,
    input logic [EW-1:0] i_drain_entry,
    input logic [R-1:0] i_drn_ev,
    output logic o_drain_valid,
    output logic [R-1:0][31:0] o_drain_data,
    output logic [R-1:0] o_drain_poison,
    // read errors: corrected words, lowest uncorrectable row and its syndrome
    output logic [CNT_W-1:0] o_u_ce_cnt,
    output logic o_u_ue,
    output logic [1:0] o_u_ue_row,
    output logic [ACC_CHK-1:0] o_u_ue_syn,
    output logic o_u_ue_bank,
    output logic [EW-1:0] o_u_ue_entry,
    output logic [CNT_W-1:0] o_s_ce_cnt,
    output logic o_s_ue,
    output logic [1:0] o_s_ue_row,
    output logic [ACC_CHK-1:0] o_s_ue_syn,
    output logic o_s_ue_bank,
    output logic [EW-1:0] o_s_ue_entry,
    output logic [CNT_W-1:0] o_d_ce_cnt,
    output logic o_d_ue,
    output logic [1:0] o_d_ue_row,
    output logic [ACC_CHK-1:0] o_d_ue_syn,
    output logic o_d_ue_bank,
    output logic [EW-1:0] o_d_ue_entry,
    // status
    output logic o_inj_done,
    output logic o_upd_busy,  // reductions or pipeline
    output logic o_drn_busy
);

  // One lane with the accumulator's capacity per lane: the same entries per bank.
  function automatic cfg_t lane_cfg(input cfg_t c);
    cfg_t l;
    l           = c;
    l.NUM_LANES = 1;
    l.ACC_BYTES = c.ACC_BYTES / c.NUM_LANES;
    return l;
  endfunction
  localparam cfg_t LCFG = lane_cfg(CFG);
  localparam int unsigned LL = LCFG.NUM_LANES;

  // ------------------------------------------------------------ INT8 reduction
  logic                       red_valid;
  logic [R-1:0][LL-1:0][31:0] red_sum;
  logic [R-1:0][LL-1:0]       red_poison;
  logic                       red_busy;

  ri_acc_red #(
      .CFG(LCFG)
  ) u_red (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_valid      (i_int_valid),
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
  logic                       fred_valid;
  logic [R-1:0][LL-1:0][31:0] fred_sum;
  logic [R-1:0][LL-1:0]       fred_poison;
  logic                       fred_busy;

  ri_acc_bred #(
      .CFG(LCFG)
  ) u_bred (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_valid      (i_bf_valid),
      .i_fp8        (i_grp.fp8),
      .i_marker     (i_grp.marker),
      .i_bpos       (i_grp.bpos),
      .i_qlast      (i_grp.qlast),
      .i_prod       (i_prod),
      .i_prod_poison(i_prod_poison),
      .i_slot_valid (i_slot_valid),
      .i_row        (i_row),
      .o_valid      (fred_valid),
      .o_sum        (fred_sum),
      .o_poison     (fred_poison),
      .o_busy       (fred_busy)
  );

  // ------------------------------------------------------------ injection fields
  // Registered once in the slice, so no slice input reaches the RAM write data in its
  // cycle (a slice can be laid out on its own); arming takes effect one cycle later.
  logic              inj_arm_r;
  logic              inj_every_r;
  logic              inj_acc_r;
  logic [CODE_W-1:0] inj_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_arm_r   <= 1'b0;
      inj_every_r <= 1'b0;
      inj_acc_r   <= 1'b0;
    end else begin
      inj_arm_r   <= i_inj_arm;
      inj_every_r <= i_inj_every;
      inj_acc_r   <= i_inj_acc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inj_arm) begin
      inj_mask_r <= i_inj_mask;
    end
  end

  // ------------------------------------------------------------ read-modify-write
  logic [   7:0]                   u_ue_idx;
  logic                            rmw_busy;
  logic                            f4_vld;
  logic                            f4_fold;
  logic                            f4_fp;
  logic                            f4_bank;
  logic [HW-1:0]                   f4_entry;
  logic                            f4_pg_last;
  logic [ R-1:0]                   f4_pres;
  logic [ R-1:0][LL-1:0][ACC_DW:0] p_int;
  logic [ R-1:0][LL-1:0][ACC_DW:0] p_fp;
  logic                            srow0;
  logic                            sinj;

  ri_acc_rmw #(
      .CFG(LCFG)
  ) u_rmw (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_flush          (i_flush),
      .i_inj_arm        (inj_arm_r),
      .i_inj_every      (inj_every_r),
      .i_inj_acc        (inj_acc_r),
      .i_inj_mask       (inj_mask_r),
      .i_s0_vld         (i_s0_vld),
      .i_s0_upd         (i_s0_upd),
      .i_s0_bank        (i_s0_bank),
      .i_s0_entry       (i_s0_entry),
      .i_s0_pg_last     (i_s0_pg_last),
      .i_s0_fp          (i_s0_fp),
      .i_s0_int4        (i_s0_int4),
      .i_s0_gend        (i_s0_gend),
      .i_s0_rmask       (i_s0_rmask),
      .i_s0_ev          (i_s0_ev),
      .i_sum_valid      (red_valid),
      .i_sum            (red_sum),
      .i_sum_poison     (red_poison),
      .i_fsum_valid     (fred_valid),
      .i_fsum           (fred_sum),
      .i_fsum_poison    (fred_poison),
      .i_rdata          (i_rdata),
      .o_we             (o_we),
      .o_wclr           (o_wclr),
      .o_wbank          (o_wbank),
      .o_wentry         (o_wentry),
      .o_wfull          (o_wfull),
      .o_wdata          (o_wdata),
      .o_f4_vld         (f4_vld),
      .o_f4_fold        (f4_fold),
      .o_f4_fp          (f4_fp),
      .o_f4_bank        (f4_bank),
      .o_f4_entry       (f4_entry),
      .o_f4_pg_last     (f4_pg_last),
      .o_f4_pres        (f4_pres),
      .o_p_int          (p_int),
      .o_p_fp           (p_fp),
      .i_srow0          (srow0),
      .o_sinj           (sinj),
      .i_bank_release   (i_bank_release),
      .i_bank_release_id(i_bank_release_id),
      .o_ce_cnt         (o_u_ce_cnt),
      .o_ue             (o_u_ue),
      .o_ue_idx         (u_ue_idx),
      .o_ue_syn         (o_u_ue_syn),
      .o_ue_bank        (o_u_ue_bank),
      .o_ue_entry       (o_u_ue_entry),
      .o_inj_done       (o_inj_done),
      .o_busy           (rmw_busy)
  );

  // ------------------------------------------------------------ INT4 fold
  logic [7:0]                            s_ue_idx;
  logic                                  fold_busy;
  logic [1:0][R-1:0][LL-1:0][CODE_W-1:0] s_rdata;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned r = 0; r < R; r++) begin
        s_rdata[b][r] = i_rdata[b][1][r];
      end
    end
  end

  ri_acc_fold #(
      .CFG(LCFG)
  ) u_fold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_flush          (i_flush),
      .i_f4_vld         (f4_vld),
      .i_f4_fold        (f4_fold),
      .i_f4_fp          (f4_fp),
      .i_f4_bank        (f4_bank),
      .i_f4_entry       (f4_entry),
      .i_f4_pg_last     (f4_pg_last),
      .i_f4_pres        (f4_pres),
      .i_p_int          (p_int),
      .i_p_fp           (p_fp),
      .i_s5_scale       (i_s5_scale),
      .i_s5_scp         (i_s5_scp),
      .i_s5_sev         (i_s5_sev),
      .i_rdata          (s_rdata),
      .o_row0           (srow0),
      .i_inj            (sinj),
      .i_inj_mask       (inj_mask_r),
      .o_swe            (o_swe),
      .o_sbank          (o_sbank),
      .o_sentry         (o_sentry),
      .o_swdata         (o_swdata),
      .o_sfull          (o_sfull),
      .i_bank_release   (i_bank_release),
      .i_bank_release_id(i_bank_release_id),
      .o_ce_cnt         (o_s_ce_cnt),
      .o_ue             (o_s_ue),
      .o_ue_idx         (s_ue_idx),
      .o_ue_syn         (o_s_ue_syn),
      .o_ue_bank        (o_s_ue_bank),
      .o_ue_entry       (o_s_ue_entry),
      .o_busy           (fold_busy)
  );

  // ------------------------------------------------------------ drain path
  logic [7:0] d_ue_idx;

  ri_acc_drain #(
      .CFG(LCFG)
  ) u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_flush       (i_flush),
      .i_drain_valid (i_drain_valid),
      .i_drain_bank  (i_drain_bank),
      .i_drain_entry (i_drain_entry),
      .i_ev          (i_drn_ev),
      .i_rdata       (i_rdata),
      .o_drain_valid (o_drain_valid),
      .o_drain_data  (o_drain_data),
      .o_drain_poison(o_drain_poison),
      .o_ce_cnt      (o_d_ce_cnt),
      .o_ue          (o_d_ue),
      .o_ue_idx      (d_ue_idx),
      .o_ue_syn      (o_d_ue_syn),
      .o_ue_bank     (o_d_ue_bank),
      .o_ue_entry    (o_d_ue_entry),
      .o_busy        (o_drn_busy)
  );

  // With one lane the word index of the slice is the row.
  assign o_u_ue_row = u_ue_idx[1:0];
  assign o_d_ue_row = d_ue_idx[1:0];
  assign o_s_ue_row = s_ue_idx[1:0];
  assign o_upd_busy = red_busy || fred_busy || rmw_busy || fold_busy;

  logic unused_idx;
  assign unused_idx = ^{u_ue_idx[7:2], d_ue_idx[7:2], s_ue_idx[7:2]};

  // ------------------------------------------------------------ parameter checks
  if (LL != 1 || acc_entries(
          LCFG
      ) != acc_entries(
          CFG
      ) || acc_entry_w(
          LCFG
      ) != EW) begin : g_bad_slice
    $error("ri_acc_lane: a slice is one lane with the accumulator's entries");
  end

endmodule
