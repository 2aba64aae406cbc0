// ri_acc_rmw: accumulator read-modify-write pipeline of one lane slice (its lanes' words
// in every row of the entry) with forwarding and error injection. One group enters per
// cycle, never stalled; the control (ri_acc_ctl) gives it at stage 0, reads the RAMs and
// looks up the entry's row valid bits, taken at U-2. U = 3:
//   U-3 RAM read; U-2 RAM output (the entry's half), rows replaced by a forwarded write,
//   registered; U-1 SECDED decode, rows replaced by the write-stage value; U INT32 old +
//   row sums (one forwarding mux, one adder), FP32 fadd stage 1; U+1 INT32 write WI,
//   FP32 fadd stage 2; U+2 FP32 write WF.
// The write stage (ri_acc_rmw_wb) encodes, injects and writes the group's rows; o_we,
// o_wclr, o_wbank, o_wentry and o_wfull let the control set or clear valid bits and flag.
// Forwarding per row, newest write first: INT32 adder loop (distance 1), FP32 adder output
// (distance 2), the write stage at U-1 and U-2, the last-write register at U-2. INT4
// layers: the words here are the group partials; a gend group reads all rows, empties
// them at its write stage (forwarded as empty, no RAM write) and hands its partials and
// their presence to the fold (ri_acc_rmw_i4 to ri_acc_fold: INT32 at stage 4, binary32
// at stage 5, with a late forward of a BF16 write one cycle ahead). Stage U accumulates in
// ri_acc_rmw_add. FP32 spacing and one operand type and layer kind in the pipeline are
// asserted, so the write stages share the write port.
// Latency: write WI (INT8) or WF + PRE (BF16) cycles after the port cycle. No handshake.
// Entry-wide registers on gated clocks.
module ri_acc_rmw
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_VISION,
    localparam int unsigned L       = CFG.NUM_LANES,
    localparam int unsigned R       = ACC_ROWS,
    localparam int unsigned E       = acc_entries(CFG),
    localparam int unsigned EW      = acc_entry_w(CFG),
    localparam int unsigned CODE_W  = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned NW      = R * CFG.NUM_LANES,
    localparam int unsigned CNT_W   = $clog2(NW + 1),
    localparam int unsigned RED_LAT = (clog2(CFG.NUM_SLOTS) + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable: gated clocks always on
    input logic i_flush,
    // register fields: error injection
    input logic i_inj_arm,
    input logic i_inj_every,
    input logic i_inj_acc,  // inj_target == INJ_ACC
    input logic [CODE_W-1:0] i_inj_mask,
    // group at stage 0 (ri_acc_ctl), the RAM read of its entry in this cycle
    input logic i_s0_vld,  // a group (update or marker)
    input logic i_s0_upd,  // an update (not a marker)
    input logic i_s0_bank,
    input logic [EW-1:0] i_s0_entry,
    input logic i_s0_pg_last,
    input logic i_s0_fp,  // BF16 group
    input logic i_s0_int4,  // INT4 layer: partial words, folded at gend
    input logic i_s0_gend,  // INT4 gend group: folds and empties the entry's partials
    input logic [R-1:0] i_s0_rmask,  // rows with products (INT8: all, marker: none)
    input logic [R-1:0] i_s0_ev,  // row valid bits of its entry (before this cycle's write)
    // INT8 row sums (RED_LAT cycles after the port cycle)
    input logic i_sum_valid,
    input logic [R-1:0][L-1:0][31:0] i_sum,
    input logic [R-1:0][L-1:0] i_sum_poison,
    // BF16 quad sums, placed by row (BRED_LAT cycles after the port cycle: stage U)
    input logic i_fsum_valid,
    input logic [R-1:0][L-1:0][31:0] i_fsum,
    input logic [R-1:0][L-1:0] i_fsum_poison,
    // storage
    input logic [1:0][1:0][R-1:0][L-1:0][CODE_W-1:0] i_rdata,  // [bank][half]
    output logic [R-1:0] o_we,  // per accumulator row
    output logic o_wclr,  // INT4 gend: the entry's partials become empty
    output logic o_wbank,
    output logic [EW-1:0] o_wentry,
    output logic o_wfull,  // the write completes its bank (pg_last group or marker)
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wdata,
    // INT4 group at stage 4 and its partials (ri_acc_fold)
    output logic o_f4_vld,
    output logic o_f4_fold,
    output logic o_f4_fp,
    output logic o_f4_bank,
    output logic [EW-2:0] o_f4_entry,
    output logic o_f4_pg_last,
    output logic [R-1:0] o_f4_pres,
    output logic [R-1:0][L-1:0][ACC_DW:0] o_p_int,  // stage 4
    output logic [R-1:0][L-1:0][ACC_DW:0] o_p_fp,  // stage 5
    // injection into the sum write of the same cycle (ri_acc_fold)
    input logic i_srow0,
    output logic o_sinj,
    // bank release (assertions and the shadow model only)
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_bank_release,
    input logic i_bank_release_id,
    /* verilator lint_on UNUSEDSIGNAL */
    // read errors of the update path (stage U-1)
    output logic [CNT_W-1:0] o_ce_cnt,
    output logic o_ue,
    output logic [7:0] o_ue_idx,
    output logic [ACC_CHK-1:0] o_ue_syn,
    output logic o_ue_bank,
    output logic [EW-1:0] o_ue_entry,
    // status
    output logic o_inj_done,
    output logic o_busy
);

  localparam int unsigned U = (RED_LAT > 3) ? RED_LAT : 3;
  localparam int unsigned WI = U + 1;  // INT32 write stage; FP32 adder stage 2
  localparam int unsigned WF = U + 2;  // FP32 write stage
  localparam int unsigned RS = U - 3;  // read stage
  // BF16 quad sums arrive BRED_LAT cycles after the port cycle: a BF16 group enters
  // stage 0 BRED_LAT - U cycles late (ri_acc_ctl) so that they meet it at U.
  localparam int unsigned BRED_LAT = ACC_BRED_LAT;
  localparam int unsigned S2 = U - 2;  // RAM output stage
  localparam int unsigned S1 = U - 1;  // decode stage
  localparam int unsigned PW = ACC_DW + 1;

  typedef logic [R-1:0][L-1:0][PW-1:0] entry_t;  // {poison, data} per word
  typedef logic [R-1:0][L-1:0][CODE_W-1:0] code_t;
  typedef logic [R-1:0] rmask_t;

  // Group information per stage: valid and update flags are control state (reset); the
  // fields are datapath (loaded with the valid flag).
  typedef struct packed {
    logic          bank;
    logic [EW-1:0] entry;
  } adr_t;
  typedef struct packed {
    adr_t   adr;
    logic   pg_last;
    logic   fp;     // BF16 group: FP32 accumulate, write at WF
    logic   int4;   // INT4 layer
    logic   gend;   // INT4 gend: reads and empties every partial row
    rmask_t rmask;  // rows with products
  } fld_t;

  logic [WF:0] vld;  // stage holds a group (update or marker)
  logic [WF:0] upd;  // stage holds an update (not a marker)
  fld_t        fld                                            [WF+1];

  logic [WF:1] vld_r;
  logic [WF:1] upd_r;
  fld_t        fld_r                                          [WF+1];

  // ------------------------------------------------------------ group pipeline
  assign vld[0]           = i_s0_vld;
  assign upd[0]           = i_s0_upd;
  assign fld[0].adr.bank  = i_s0_bank;
  assign fld[0].adr.entry = i_s0_entry;
  assign fld[0].pg_last   = i_s0_pg_last;
  assign fld[0].fp        = i_s0_fp;
  assign fld[0].int4      = i_s0_int4;
  assign fld[0].gend      = i_s0_gend;
  assign fld[0].rmask     = i_s0_rmask;
  assign vld[WF:1]        = vld_r;
  assign upd[WF:1]        = upd_r;
  for (genvar k = 1; k <= WF; k++) begin : g_fld
    assign fld[k] = fld_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
      upd_r <= '0;
    end else begin
      for (int unsigned k = 1; k <= WF; k++) begin
        vld_r[k] <= vld[k-1] && !i_flush;
        upd_r[k] <= upd[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 1; k <= WF; k++) begin
      if (vld[k-1]) begin
        fld_r[k] <= fld[k-1];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Partial rows a group reads and writes: its product rows, every row for a gend group
  // (it folds all and empties all).
  function automatic rmask_t pmask(input fld_t a);
    return a.gend ? '1 : a.rmask;
  endfunction

  // Rows of the same entry that both stages use (pg_last and fp are not compared).
  function automatic rmask_t rows_match(input logic ua, input fld_t a, input logic ub,
                                        input fld_t b);
    return (ua && ub && (a.adr == b.adr)) ? (pmask(a) & pmask(b)) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ stage U operands
  logic   sum_vld_u;  // INT8 row sums at stage U (ri_acc_rmw_add)

  // ------------------------------------------------------------ write stage selection
  // Only one operand type is in the pipeline, so at most one write stage is active.
  logic   w_fp;  // the FP32 write stage holds a group
  fld_t   w_fld;
  logic   w_upd;  // the write stage writes rows of its entry
  rmask_t w_mask;
  logic   w_pg_last;  // the write stage completes its bank
  logic   w_gend;  // the write stage empties the entry's partials (INT4 gend)
  logic   w_pres;  // the rows it writes hold a value afterwards
  rmask_t w_ram;  // rows written to the RAM

  assign w_fp = vld[WF] && fld[WF].fp;
  assign w_fld = w_fp ? fld[WF] : fld[WI];
  assign w_upd = w_fp ? upd[WF] : (upd[WI] && !fld[WI].fp);
  assign w_mask = w_upd ? pmask(w_fld) : '0;
  assign w_gend = w_upd && w_fld.gend;
  assign w_pres = !w_fld.gend;
  assign w_ram = (w_upd && !w_fld.gend) ? w_fld.rmask : '0;
  // An INT4 group completes its bank at the sum write stage (ri_acc_fold).
  assign w_pg_last = !w_fld.int4 &&
      (w_fp ? fld[WF].pg_last : (vld[WI] && !fld[WI].fp && fld[WI].pg_last));

  // ------------------------------------------------------------ stage RS: RAM read
  rmask_t ev2_r;  // stage U-2: row valid bits sampled at the read

  always_ff @(posedge i_clk) begin
    if (upd[RS]) begin
      ev2_r <= i_s0_ev;
    end
  end

  // ------------------------------------------------------------ write stage values
  entry_t w_val;  // value of the write stage
  entry_t w_valf;  // value it leaves in the rows it writes: zero (empty) for a gend group
  entry_t wb_r;  // stage WI: INT32 result
  entry_t fnew;  // stage WF: FP32 result (adder output)
  code_t  wcode;  // encoded, before injection (ri_acc_rmw_wb)
  code_t  wl_code_r;  // last cycle's written code words
  logic   wl_vld_r;
  fld_t   wl_fld_r;
  logic   wl_pres_r;

  assign w_val  = w_fp ? fnew : wb_r;
  assign w_valf = w_gend ? '0 : w_val;

  ri_acc_rmw_wb #(
      .CFG(CFG)
  ) u_wb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_en  (i_test_en),
      .i_inj_arm  (i_inj_arm),
      .i_inj_every(i_inj_every),
      .i_inj_acc  (i_inj_acc),
      .i_inj_mask (i_inj_mask),
      .i_upd      (w_upd),
      .i_ram      (w_ram),
      .i_gend     (w_gend),
      .i_full     (w_pg_last),
      .i_bank     (w_fld.adr.bank),
      .i_entry    (w_fld.adr.entry),
      .i_val      (w_valf),
      .o_wcode    (wcode),
      .o_wl_code  (wl_code_r),
      .o_we       (o_we),
      .o_wclr     (o_wclr),
      .o_wbank    (o_wbank),
      .o_wentry   (o_wentry),
      .o_wfull    (o_wfull),
      .o_wdata    (o_wdata),
      .i_srow0    (i_srow0),
      .o_sinj     (o_sinj),
      .o_inj_done (o_inj_done)
  );

  // The fields of the last write, for the forwarding at the RAM output stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wl_vld_r <= 1'b0;
    end else begin
      wl_vld_r <= w_upd && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_upd) begin
      wl_fld_r  <= w_fld;
      wl_pres_r <= w_pres;
    end
  end

  // ------------------------------------------------------------ stage U-2: RAM output
  code_t  rdq_nxt;
  code_t  rdq_r;
  rmask_t rdq_fwd_nxt;
  rmask_t rdq_fwd_r;  // row came from a forwarded write (clean, bypass errors)
  rmask_t rdq_ev_r;  // row holds a valid value
  rmask_t rdq_ev_nxt;
  rmask_t m_w2;  // the write stage writes these rows of this group's entry now
  rmask_t m_l2;  // the write of the read cycle, which the RAM missed

  assign m_w2 = rows_match(w_upd, w_fld, upd[S2], fld[S2]);
  assign m_l2 = rows_match(wl_vld_r, wl_fld_r, upd[S2], fld[S2]);

  // The newest write wins: this cycle's write over the one of the read cycle.
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      rdq_nxt[r]     = i_rdata[fld[S2].adr.bank][fld[S2].adr.entry[EW-1]][r];
      rdq_fwd_nxt[r] = 1'b0;
      rdq_ev_nxt[r]  = ev2_r[r];
      if (m_w2[r]) begin
        rdq_nxt[r]     = wcode[r];
        rdq_fwd_nxt[r] = 1'b1;
        rdq_ev_nxt[r]  = w_pres;
      end else if (m_l2[r]) begin
        rdq_nxt[r]     = wl_code_r[r];
        rdq_fwd_nxt[r] = 1'b1;
        rdq_ev_nxt[r]  = wl_pres_r;
      end
    end
  end

  logic rdq_gclk;
  ri_clk_gate u_cg_rdq (
      .i_clk    (i_clk),
      .i_en     (upd[S2]),
      .i_test_en(i_test_en),
      .o_gclk   (rdq_gclk)
  );

  always_ff @(posedge rdq_gclk) begin
    if (upd[S2]) begin
      rdq_r     <= rdq_nxt;
      rdq_fwd_r <= rdq_fwd_nxt;
      rdq_ev_r  <= rdq_ev_nxt;
    end
  end

  // ------------------------------------------------------------ stage U-1: decode
  entry_t dec_word;
  entry_t dec_nxt;
  entry_t dec_r;
  rmask_t dec_ev_r;
  rmask_t m_w1;  // the write stage writes these rows now
  rmask_t m_u1;  // INT32: the group at U updates these rows (adder-loop forward next)
  rmask_t m_f1;  // FP32: the group in adder stage 2 updates these rows (forward at U)
  rmask_t dec_en;  // the decoded RAM row is used: report its errors
  logic   ue_nxt;
  logic   ue_u_r;  // stage U: an uncorrectable word was read (shadow check skips it)

  // A RAM row that a forwarded value replaces is not used, so its errors are not
  // reported: replaced now by the write stage (m_w1) or in the next cycle by an adder
  // loop (m_u1, m_f1: the compares that set m1_r and m2_r). Rows a BF16 group does not
  // update are not used either (an INT4 gend group uses every row: it folds them); their
  // errors are reported when the entry is drained.
  assign m_w1   = rows_match(w_upd, w_fld, upd[S1], fld[S1]);
  assign m_u1   = rows_match(upd[S1], fld[S1], upd[U], fld[U]);
  assign m_f1   = rows_match(upd[S1], fld[S1], upd[WI] && fld[WI].fp, fld[WI]);
  assign dec_en = (upd[S1] ? pmask(fld[S1]) : '0) & rdq_ev_r & ~rdq_fwd_r & ~m_w1 & ~m_u1 & ~m_f1;

  ri_acc_ecc_dec #(
      .CFG(CFG)
  ) u_dec (
      .i_en    (dec_en),
      .i_code  (rdq_r),
      .o_word  (dec_word),
      .o_ce_cnt(o_ce_cnt),
      .o_ue    (ue_nxt),
      .o_ue_idx(o_ue_idx),
      .o_ue_syn(o_ue_syn)
  );
  assign o_ue       = ue_nxt;
  assign o_ue_bank  = fld[S1].adr.bank;
  assign o_ue_entry = fld[S1].adr.entry;

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      dec_nxt[r] = m_w1[r] ? w_valf[r] : dec_word[r];
    end
  end

  logic dec_gclk;
  ri_clk_gate u_cg_dec (
      .i_clk    (i_clk),
      .i_en     (upd[S1]),
      .i_test_en(i_test_en),
      .o_gclk   (dec_gclk)
  );

  always_ff @(posedge dec_gclk) begin
    if (upd[S1]) begin
      dec_r    <= dec_nxt;
      dec_ev_r <= (rdq_ev_r & ~m_w1) | (m_w1 & {R{w_pres}});
      ue_u_r   <= ue_nxt;
    end
  end

  // Adder-loop selects for stage U, resolved one cycle early from registered fields:
  // INT32 takes the group now at U (at WI next cycle), FP32 the group now in adder stage
  // 2 (at WF next cycle, its result on the adder output). A gend group ahead leaves the
  // rows empty (m1z). A BF16 group one cycle ahead updates rows this (gend) group only
  // folds: present, their value is taken at WI from its write (m1f, the late forward).
  rmask_t m1_r;
  rmask_t m1z_r;
  rmask_t m1f_r;
  rmask_t m2_r;
  rmask_t m_f1x;  // the FP32 forward of rows the newer group does not cover
  assign m_f1x = m_f1 & ~m_u1;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      m1_r  <= '0;
      m1z_r <= '0;
      m1f_r <= '0;
      m2_r  <= '0;
    end else begin
      m1_r  <= (fld[U].gend || fld[U].fp) ? '0 : m_u1;
      m1f_r <= (fld[U].gend || !fld[U].fp) ? '0 : m_u1;
      m1z_r <= (fld[U].gend ? m_u1 : '0) | (fld[WI].gend ? m_f1x : '0);
      m2_r  <= fld[WI].gend ? '0 : m_f1x;
    end
  end

  // ------------------------------------------------------------ stage U: accumulate
  entry_t old_u;  // INT32 old value
  entry_t fold_u;  // FP32 old value
  rmask_t dec_sel;  // the decoded row is the old value
  rmask_t pres_u;  // partial rows present after this group's update

  assign dec_sel = dec_ev_r & ~m1z_r;
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      pres_u[r] = fld[U].rmask[r] || m1_r[r] || m1f_r[r] || m2_r[r] || dec_sel[r];
    end
  end

  // INT32 and FP32 accumulate loops (ri_acc_rmw_add); the FP32 adder advances with a
  // BF16 update at U or in its second stage.
  ri_acc_rmw_add #(
      .CFG(CFG)
  ) u_add (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_sum_valid  (i_sum_valid),
      .i_sum        (i_sum),
      .i_sum_poison (i_sum_poison),
      .i_fsum       (i_fsum),
      .i_fsum_poison(i_fsum_poison),
      .i_int_en     (upd[U] && !fld[U].fp),
      .i_f_en       ((upd[U] && fld[U].fp) || (upd[WI] && fld[WI].fp)),
      .i_rmask      (fld[U].rmask),
      .i_m1         (m1_r),
      .i_m2         (m2_r),
      .i_dec_sel    (dec_sel),
      .i_dec        (dec_r),
      .o_sum_vld    (sum_vld_u),
      .o_old_int    (old_u),
      .o_old_fp     (fold_u),
      .o_wb         (wb_r),
      .o_fnew       (fnew)
  );

  // ------------------------------------------------------------ INT4: partials to the fold
  rmask_t pres5;  // present partial rows of the group at stage 5
  entry_t fo5;  // its binary32 partials of the rows without products
  rmask_t m_lw;  // rows the write stage writes now (a BF16 group one cycle ahead)

  assign m_lw = rows_match(upd[WI], fld[WI], w_upd, w_fld);

  ri_acc_rmw_i4 #(
      .CFG(CFG)
  ) u_i4 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_en   (i_test_en),
      .i_u_vld     (vld[U]),
      .i_u_hold    (upd[U] && fld[U].fp && fld[U].gend),
      .i_u_pres    (pres_u),
      .i_u_old     (fold_u),
      .i_wi_vld    (vld[WI]),
      .i_wi_upd    (upd[WI]),
      .i_wi_int4   (fld[WI].int4),
      .i_wi_gend   (fld[WI].gend),
      .i_wi_fp     (fld[WI].fp),
      .i_wi_bank   (fld[WI].adr.bank),
      .i_wi_entry  (fld[WI].adr.entry),
      .i_wi_pg_last(fld[WI].pg_last),
      .i_m_lw      (m_lw),
      .i_w_val     (w_valf),
      .i_wb        (wb_r),
      .i_wf_rmask  (fld[WF].rmask),
      .i_fnew      (fnew),
      .o_f4_vld    (o_f4_vld),
      .o_f4_fold   (o_f4_fold),
      .o_f4_fp     (o_f4_fp),
      .o_f4_bank   (o_f4_bank),
      .o_f4_entry  (o_f4_entry),
      .o_f4_pg_last(o_f4_pg_last),
      .o_f4_pres   (o_f4_pres),
      .o_p_int     (o_p_int),
      .o_p_fp      (o_p_fp),
      .o_pres5     (pres5),
      .o_fo5       (fo5)
  );

  assign o_busy = (vld_r != '0);

  // ------------------------------------------------------------ parameter checks
  if (EW > 8 || EW < 2) begin : g_bad_ew
    $error("ri_acc_rmw: entry index wider than grp_t.entry or too narrow for two halves");
  end
  if (CODE_W != 40) begin : g_bad_code
    $error("ri_acc_rmw: accumulator code word is not 40 bits");
  end
  if (U != 3 || BRED_LAT <= U) begin : g_bad_u
    $error("ri_acc_rmw: built for U = 3 and BF16 quad sums after U");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------- shadow model of the banks
  // The last value written to every row of every entry, kept outside the pipeline. The
  // old value the adder uses for each row it updates must equal it (or this cycle's write
  // of the same row), whatever path forwarding took.
  entry_t                  shadow_r   [2*E];
  logic   [2*E-1:0][R-1:0] shadow_v_r;
  entry_t                  shadow_exp;
  entry_t                  old_used;
  rmask_t                  sh_rows;
  logic   [   EW:0]        sh_idx_u;
  logic   [   EW:0]        sh_idx_w;

  assign sh_idx_u = {fld[U].adr.bank, fld[U].adr.entry};
  assign sh_idx_w = {w_fld.adr.bank, w_fld.adr.entry};
  assign old_used = fld[U].fp ? fold_u : old_u;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      shadow_v_r <= '0;
    end else begin
      if (w_upd) begin
        shadow_v_r[sh_idx_w] <= w_pres ? (shadow_v_r[sh_idx_w] | w_mask)
                                       : (shadow_v_r[sh_idx_w] & ~w_mask);
      end
      if (i_bank_release) begin
        for (int unsigned e = 0; e < E; e++) begin
          shadow_v_r[{i_bank_release_id, EW'(e)}] <= '0;
        end
      end
    end
    for (int unsigned r = 0; r < R; r++) begin
      if (w_mask[r]) begin
        shadow_r[sh_idx_w][r] <= w_valf[r];
      end
    end
  end

  // A gend group folds the rows it has no products for with their current partials: at
  // its write stage they must be the shadow's (present rows) or absent.
  logic   ue4_r;
  logic   ue5_r;
  rmask_t gd_bad;
  entry_t gd_p;
  rmask_t gd_pres;
  always_ff @(posedge i_clk) begin
    if (vld[U]) ue4_r <= ue_u_r;
    if (vld[WI]) ue5_r <= ue4_r;
  end
  assign gd_p    = w_fp ? fo5 : wb_r;
  assign gd_pres = w_fp ? pres5 : o_f4_pres;
  always_comb begin
    gd_bad = '0;
    for (int unsigned r = 0; r < R; r++) begin
      if (!w_fld.rmask[r] && ((gd_pres[r] != shadow_v_r[sh_idx_w][r]) ||
                              (gd_pres[r] && gd_p[r] != shadow_r[sh_idx_w][r]))) begin
        gd_bad[r] = 1'b1;
      end
    end
  end

  a_fold_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_gend && !(w_fp ? ue5_r : ue4_r)) |-> (gd_bad == '0))
  else
    $error(
        "ri_acc_rmw: gend group of bank %0d entry %0d folds wrong partials in rows %b",
        w_fld.adr.bank,
        w_fld.adr.entry,
        gd_bad
    );

  always_comb begin
    sh_rows = '0;
    for (int unsigned r = 0; r < R; r++) begin
      if (w_mask[r] && sh_idx_w == sh_idx_u) begin
        shadow_exp[r] = w_valf[r];
      end else if (shadow_v_r[sh_idx_u][r]) begin
        shadow_exp[r] = shadow_r[sh_idx_u][r];
      end else begin
        shadow_exp[r] = '0;
      end
      if (fld[U].rmask[r] && (old_used[r] != shadow_exp[r])) begin
        sh_rows[r] = 1'b1;
      end
    end
  end

  a_fwd_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd[U] && !ue_u_r) |-> (sh_rows == '0))
  else
    $error(
        "ri_acc_rmw: read-modify-write of bank %0d entry %0d rows %b missed an update",
        fld[U].adr.bank,
        fld[U].adr.entry,
        sh_rows
    );

  // Pipeline alignment: the row sums and quad sums arrive with their group.
  a_sum_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_vld_u == (vld[U] && !fld[U].fp))
  else $error("ri_acc_rmw: INT8 row sums and group information misaligned");
  a_fsum_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fsum_valid == (vld[U] && fld[U].fp))
  else $error("ri_acc_rmw: BF16 quad sums and group information misaligned");

  // FP32 spacing: two quad sums of one (bank, entry, row) are never in consecutive
  // cycles (the adder would not have the earlier result yet).
  a_fp_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (upd[U] && fld[U].fp) |-> ((m1f_r & fld[U].rmask) == '0))
  else
    $error(
        "ri_acc_rmw: quad sums of bank %0d entry %0d in consecutive cycles",
        fld[U].adr.bank,
        fld[U].adr.entry
    );

  // A BF16 or FP8 group updates at most one row per quad (the accumulate adders per lane):
  // one row at Sensor-hub (one quad per group), at most four otherwise (FP8 quads).
  a_fp_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd[U] && fld[U].fp) |-> ($countones(
      fld[U].rmask
  ) <= ((CFG.NUM_SLOTS / 4 == 1) ? 1 : R)))
  else $error("ri_acc_rmw: BF16 or FP8 group with more rows than quads");

  for (genvar k = 1; k <= WF; k++) begin : g_a_mix
    a_no_mix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (vld[0] && vld[k]) |-> (fld[0].fp == fld[k].fp && fld[0].int4 == fld[k].int4))
    else $error("ri_acc_rmw: groups of two operand types or layer kinds in the pipeline");
  end

  // One operand type in the pipeline at a time (ri_acc_ctl checks the entry); no release
  // while a group of the bank is in the pipeline.
  for (genvar k = 1; k <= WF; k++) begin : g_a_rel
    a_release_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && vld[k]) |-> (fld[k].adr.bank != i_bank_release_id))
    else $error("ri_acc_rmw: bank %0d released with a group in stage %0d", i_bank_release_id, k);
  end

  // Forwarding cases, for coverage.
  c_fwd_loop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[U] && !fld[U].fp && (m1_r != '0));
  c_fwd_floop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[U] && fld[U].fp && (m2_r != '0));
  c_fwd_dec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S1] && (m_w1 != '0));
  c_fwd_ram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S2] && (m_w2 != '0));
  c_fwd_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[U] && (m1z_r != '0));
  c_fwd_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    upd[WI] && fld[WI].fp && fld[WI].gend && (m_lw != '0));
  c_fwd_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S2] && ((m_l2 & ~m_w2) != '0));
  c_fp_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    upd[U] && fld[U].fp && upd[WI] && fld[WI].fp && (fld[WI].adr == fld[U].adr));
`endif

endmodule
