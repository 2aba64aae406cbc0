// ri_acc_rmw: accumulator read-modify-write pipeline of one lane slice (its lanes' words
// in every row of the entry) with forwarding and error injection. One group enters per
// cycle, never stalled. The control (ri_acc_ctl) gives the group at stage 0 (INT8 in its
// port cycle, BF16 PRE = BRED_LAT - U cycles later), reads the RAMs and looks up the
// entry's row valid bits, taken at U-2. U = 3:
//   U-3  RAM read of the group's entry; U-2  RAM output, rows replaced by a forwarded
//   write word, registered; U-1  SECDED decode, rows replaced by the write-stage value;
//   U    INT32 old + row sums (one forwarding mux, one adder), FP32 fadd stage 1;
//   U+1  INT32 write stage WI, FP32 fadd stage 2;  U+2  FP32 write stage WF
// The write stage encodes, injects and writes the group's rows (all rows for INT8, the
// rows of its quads for BF16); o_we, o_wbank, o_wentry and o_wfull (pg_last) let the
// control set valid bits and the full flag. Forwarding is per row, newest write first:
// INT32 from the adder loop (distance 1), the write stage at U-1 and U-2, the last-write
// register at U-2; FP32 from the adder output into its input (distance 2), then the same
// paths one cycle later. The scheduler keeps two quad sums of one (entry, row) two cycles
// apart (asserted). INT8 and BF16 groups never share the pipeline (a command starts only
// with the update path empty; asserted), so the two write stages share the write port.
// Latency: write WI (INT8) or WF + PRE (BF16) cycles after the port cycle. No handshake.
// The entry-wide stage registers run on gated clocks (ri_clk_gate).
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
    input logic [R-1:0] i_s0_rmask,  // rows written (all rows for INT8)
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
    input logic [1:0][R-1:0][L-1:0][CODE_W-1:0] i_rdata,
    output logic [R-1:0] o_we,  // per accumulator row
    output logic o_wbank,
    output logic [EW-1:0] o_wentry,
    output logic o_wfull,  // the write completes its bank (pg_last group or marker)
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wdata,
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
    rmask_t rmask;  // rows written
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

  // Rows of the same entry that both stages update (pg_last and fp are not compared).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rmask_t rows_match(input logic ua, input fld_t a, input logic ub,
                                        input fld_t b);
    return (ua && ub && (a.adr == b.adr)) ? (a.rmask & b.rmask) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ row sums at stage U
  entry_t sum_u;  // INT8 row sums
  logic   sum_vld_u;
  entry_t fsum_u;  // BF16 quad sums

  if (U == RED_LAT) begin : g_sum_direct
    always_comb begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          sum_u[r][p] = {i_sum_poison[r][p], i_sum[r][p]};
        end
      end
    end
    assign sum_vld_u = i_sum_valid;
  end else begin : g_sum_delay
    localparam int unsigned D = U - RED_LAT;
    entry_t         dly_r[D];
    logic   [D-1:0] dv_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dv_r <= '0;
      end else begin
        dv_r[0] <= i_sum_valid && !i_flush;
        for (int unsigned k = 1; k < D; k++) begin
          dv_r[k] <= dv_r[k-1] && !i_flush;
        end
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_sum_valid) begin
        for (int unsigned r = 0; r < R; r++) begin
          for (int unsigned p = 0; p < L; p++) begin
            dly_r[0][r][p] <= {i_sum_poison[r][p], i_sum[r][p]};
          end
        end
      end
      for (int unsigned k = 1; k < D; k++) begin
        if (dv_r[k-1]) begin
          dly_r[k] <= dly_r[k-1];
        end
      end
    end
    assign sum_u     = dly_r[D-1];
    assign sum_vld_u = dv_r[D-1];
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        fsum_u[r][p] = {i_fsum_poison[r][p], i_fsum[r][p]};
      end
    end
  end

  // ------------------------------------------------------------ write stage selection
  // Only one operand type is in the pipeline, so at most one write stage is active.
  logic   w_fp;  // the FP32 write stage holds a group
  fld_t   w_fld;
  logic   w_upd;  // the write stage writes rows of its entry
  rmask_t w_mask;
  logic   w_pg_last;  // the write stage completes its bank

  assign w_fp      = vld[WF] && fld[WF].fp;
  assign w_fld     = w_fp ? fld[WF] : fld[WI];
  assign w_upd     = w_fp ? upd[WF] : (upd[WI] && !fld[WI].fp);
  assign w_mask    = w_upd ? w_fld.rmask : '0;
  assign w_pg_last = w_fp ? fld[WF].pg_last : (vld[WI] && !fld[WI].fp && fld[WI].pg_last);

  // ------------------------------------------------------------ stage RS: RAM read
  rmask_t ev2_r;  // stage U-2: row valid bits sampled at the read

  always_ff @(posedge i_clk) begin
    if (upd[RS]) begin
      ev2_r <= i_s0_ev;
    end
  end

  // ------------------------------------------------------------ write stage values
  entry_t wb_r;  // stage WI: INT32 result
  entry_t fnew;  // stage WF: FP32 result (adder output)
  entry_t w_val;  // value of the write stage
  code_t  wcode;  // encoded, before injection
  code_t  wl_code_r;  // last cycle's written code words
  logic   wl_vld_r;
  fld_t   wl_fld_r;

  assign w_val = w_fp ? fnew : wb_r;

  for (genvar w = 0; w < NW; w++) begin : g_enc
    logic [ACC_CHK-1:0] chk;
    ri_secded_enc #(
        .DW(PW)
    ) u_enc (
        .i_data (w_val[w/L][w%L]),
        .o_check(chk)
    );
    assign wcode[w/L][w%L] = {chk, w_val[w/L][w%L]};
  end

  // ------------------------------------------------------------ stage U-2: RAM output
  code_t  rdq_nxt;
  code_t  rdq_r;
  rmask_t rdq_fwd_nxt;
  rmask_t rdq_fwd_r;  // row came from a forwarded write (clean, bypass errors)
  rmask_t rdq_ev_r;  // row holds a valid value
  rmask_t m_w2;  // the write stage writes these rows of this group's entry now
  rmask_t m_l2;  // the write of the read cycle, which the RAM missed

  assign m_w2 = rows_match(w_upd, w_fld, upd[S2], fld[S2]);
  assign m_l2 = rows_match(wl_vld_r, wl_fld_r, upd[S2], fld[S2]);

  // The newest write wins: this cycle's write over the one of the read cycle.
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      rdq_nxt[r]     = i_rdata[fld[S2].adr.bank][r];
      rdq_fwd_nxt[r] = 1'b0;
      if (m_w2[r]) begin
        rdq_nxt[r]     = wcode[r];
        rdq_fwd_nxt[r] = 1'b1;
      end else if (m_l2[r]) begin
        rdq_nxt[r]     = wl_code_r[r];
        rdq_fwd_nxt[r] = 1'b1;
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
      rdq_ev_r  <= ev2_r | rdq_fwd_nxt;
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
  // update are not used either; their errors are reported when the entry is drained.
  assign m_w1   = rows_match(w_upd, w_fld, upd[S1], fld[S1]);
  assign m_u1   = rows_match(upd[S1], fld[S1], upd[U], fld[U]);
  assign m_f1   = rows_match(upd[S1], fld[S1], upd[WI] && fld[WI].fp, fld[WI]);
  assign dec_en = (upd[S1] ? fld[S1].rmask : '0) & rdq_ev_r & ~rdq_fwd_r & ~m_w1 & ~m_u1 & ~m_f1;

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
      dec_nxt[r] = m_w1[r] ? w_val[r] : dec_word[r];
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
      dec_ev_r <= rdq_ev_r | m_w1;
      ue_u_r   <= ue_nxt;
    end
  end

  // Adder-loop selects for stage U, resolved one cycle early from registered fields:
  // INT32 takes the group now at U (at WI next cycle), FP32 the group now in adder stage
  // 2 (at WF next cycle, its result on the adder output).
  rmask_t m1_r;
  rmask_t m2_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_r <= '0;
      m2_r <= '0;
    end else begin
      m1_r <= i_flush ? '0 : m_u1;
      m2_r <= i_flush ? '0 : m_f1;
    end
  end

  // ------------------------------------------------------------ stage U: accumulate
  entry_t old_u;  // INT32 old value
  entry_t new_u;
  entry_t fold_u;  // FP32 old value
  logic   f_en;  // FP32 adder pipeline advances

  // INT32: one forwarding mux and one 32-bit add per word, the INT32 accumulate loop.
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (m1_r[r]) begin
          old_u[r][p] = wb_r[r][p];
        end else if (dec_ev_r[r]) begin
          old_u[r][p] = dec_r[r][p];
        end else begin
          old_u[r][p] = '0;
        end
        new_u[r][p][ACC_DW-1:0] = old_u[r][p][ACC_DW-1:0] + sum_u[r][p][ACC_DW-1:0];
        new_u[r][p][ACC_DW]     = old_u[r][p][ACC_DW] | sum_u[r][p][ACC_DW];
      end
    end
  end

  logic wb_gclk;
  ri_clk_gate u_cg_wb (
      .i_clk    (i_clk),
      .i_en     (upd[U] && !fld[U].fp),
      .i_test_en(i_test_en),
      .o_gclk   (wb_gclk)
  );

  always_ff @(posedge wb_gclk) begin
    if (upd[U] && !fld[U].fp) begin
      wb_r <= new_u;
    end
  end

  // FP32: one forwarding mux in front of the two-stage adder, the FP32 accumulate loop.
  // A row never written is +0.0 (all zero bits, as for INT32).
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (m2_r[r]) begin
          fold_u[r][p] = fnew[r][p];
        end else if (dec_ev_r[r]) begin
          fold_u[r][p] = dec_r[r][p];
        end else begin
          fold_u[r][p] = '0;
        end
      end
    end
  end

  assign f_en = (upd[U] && fld[U].fp) || (upd[WI] && fld[WI].fp);

  ri_acc_facc #(
      .CFG(CFG)
  ) u_facc (
      .i_clk    (i_clk),
      .i_test_en(i_test_en),
      .i_en     (f_en),
      .i_rmask  (fld[U].rmask),
      .i_old    (fold_u),
      .i_sum    (fsum_u),
      .o_new    (fnew)
  );

  // ------------------------------------------------------------ write stage
  logic inj_used_r;  // single-shot injection already applied while armed
  logic inj_apply;
  logic inj_done_r;

  // Injection needs word 0 (row 0, lane 0) in the write: every INT8 write, a BF16 write
  // that updates row 0.
  assign inj_apply = w_mask[0] && i_inj_arm && i_inj_acc && (i_inj_every || !inj_used_r);

  // Injection flips bits of the stored code word of word 0 only; the forwarded copies
  // stay clean.
  always_comb begin
    o_wdata = wcode;
    if (inj_apply) begin
      o_wdata[0][0] = wcode[0][0] ^ i_inj_mask;
    end
  end
  assign o_we     = w_mask;
  assign o_wbank  = w_fld.adr.bank;
  assign o_wentry = w_fld.adr.entry;
  assign o_wfull  = w_pg_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_used_r <= 1'b0;
      inj_done_r <= 1'b0;
      wl_vld_r   <= 1'b0;
    end else begin
      inj_done_r <= inj_apply;
      if (!i_inj_arm) begin
        inj_used_r <= 1'b0;
      end else if (inj_apply && !i_inj_every) begin
        inj_used_r <= 1'b1;
      end
      wl_vld_r <= w_upd && !i_flush;
    end
  end
  assign o_inj_done = inj_done_r;

  logic wl_gclk;
  ri_clk_gate u_cg_wl (
      .i_clk    (i_clk),
      .i_en     (w_upd),
      .i_test_en(i_test_en),
      .o_gclk   (wl_gclk)
  );

  always_ff @(posedge wl_gclk) begin
    if (w_upd) begin
      wl_code_r      <= wcode;
      wl_fld_r       <= w_fld;
      wl_fld_r.rmask <= w_mask;
    end
  end

  assign o_busy = (vld_r != '0);

  // ------------------------------------------------------------ parameter checks
  if (EW > 8) begin : g_bad_ew
    $error("ri_acc_rmw: entry index wider than grp_t.entry");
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
        shadow_v_r[sh_idx_w] <= shadow_v_r[sh_idx_w] | w_mask;
      end
      if (i_bank_release) begin
        for (int unsigned e = 0; e < E; e++) begin
          shadow_v_r[{i_bank_release_id, EW'(e)}] <= '0;
        end
      end
    end
    for (int unsigned r = 0; r < R; r++) begin
      if (w_mask[r]) begin
        shadow_r[sh_idx_w][r] <= w_val[r];
      end
    end
  end

  always_comb begin
    sh_rows = '0;
    for (int unsigned r = 0; r < R; r++) begin
      if (w_mask[r] && sh_idx_w == sh_idx_u) begin
        shadow_exp[r] = w_val[r];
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd[U] && fld[U].fp) |-> (m1_r == '0))
  else
    $error(
        "ri_acc_rmw: quad sums of bank %0d entry %0d in consecutive cycles",
        fld[U].adr.bank,
        fld[U].adr.entry
    );

  // A BF16 group updates at most one row per quad (the accumulate adders per lane).
  a_fp_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd[U] && fld[U].fp) |-> ($countones(
      fld[U].rmask
  ) <= ((CFG.NUM_SLOTS / 4 == 1) ? 1 : 2)))
  else $error("ri_acc_rmw: BF16 group with more rows than quads");

  for (genvar k = 1; k <= WF; k++) begin : g_a_mix
    a_no_mix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (vld[0] && vld[k]) |-> (fld[0].fp == fld[k].fp))
    else $error("ri_acc_rmw: INT8 and BF16 groups in the pipeline together");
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
  c_fwd_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S2] && ((m_l2 & ~m_w2) != '0));
  c_fp_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    upd[U] && fld[U].fp && upd[WI] && fld[WI].fp && (fld[WI].adr == fld[U].adr));
`endif

endmodule
