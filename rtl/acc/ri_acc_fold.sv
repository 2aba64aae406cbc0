// ri_acc_fold: INT4 group-end fold of one lane slice. A gend group of an INT4 layer folds
// every present partial row of its entry into the running sum of that row: t = smul(P, s)
// (ri_acc_smul, one per row), A = fadd(A, t) (ri_fp32_add, one per row), poison of t =
// partial poison OR scale-record poison, sum poison ORs it in. The sums of logical entry e
// live in physical entry e + E/2 (the upper RAM half of each row, its own ports); a row
// whose partial is not present is neither read for an error report nor written.
// Stages (numbers of the read-modify-write pipeline, U = 3): 4 the group's fields and its
// INT32 partials enter (smul part A); 5 its binary32 partials enter (part B), the control
// reads the sum words and their valid bits (SR); 6 sum RAM output, rows replaced by a
// forwarded sum write, registered (part C); 7 SECDED decode, rows replaced by the write
// stage (part D); 8 old sum = sum-adder forward, decoded word or +0.0, fadd stage 1 (F1);
// 9 fadd stage 2; 10 encode and write the present rows (WS), full strobe of a pg_last INT4
// group (marker or not: every INT4 group travels to WS). Forwarding per row, newest write
// first: distance 2 from the adder output, 3 the write stage at the decode, 4 the write
// stage at the RAM output, 5 the last-write register; two folds of one entry are never in
// consecutive cycles (asserted, a_gend_spacing).
// Latency: sum write 6 cycles after stage 4. No handshake. Entry-wide registers run on
// gated clocks (ri_clk_gate).
module ri_acc_fold
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned L      = CFG.NUM_LANES,
    localparam int unsigned R      = ACC_ROWS,
    localparam int unsigned E      = acc_entries(CFG),
    localparam int unsigned EW     = acc_entry_w(CFG),
    localparam int unsigned HW     = EW - 1,                // index within a RAM half
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned PW     = ACC_DW + 1,
    localparam int unsigned NW     = R * CFG.NUM_LANES,
    localparam int unsigned CNT_W  = $clog2(NW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    input logic i_flush,
    // INT4 group at stage 4 (ri_acc_rmw)
    input logic i_f4_vld,  // an INT4 group
    input logic i_f4_fold,  // a gend update: folds
    input logic i_f4_fp,  // binary32 partials
    input logic i_f4_bank,
    input logic [HW-1:0] i_f4_entry,  // logical entry (< E/2)
    input logic i_f4_pg_last,
    input logic [R-1:0] i_f4_pres,  // present partial rows
    input logic [R-1:0][L-1:0][PW-1:0] i_p_int,  // stage 4: INT32 partials
    input logic [R-1:0][L-1:0][PW-1:0] i_p_fp,  // stage 5: binary32
    // stage 5 (ri_acc_ctl): scale record and sum valid bits of the group at stage 5
    input logic [R-1:0][15:0] i_s5_scale,
    input logic i_s5_scp,  // scale record poisoned
    input logic [R-1:0] i_s5_sev,
    // sum words of both banks, one cycle after the stage-5 read
    input logic [1:0][R-1:0][L-1:0][CODE_W-1:0] i_rdata,
    // injection (decided in ri_acc_rmw)
    output logic o_row0,  // WS writes row 0
    input logic i_inj,  // inject into word 0
    input logic [CODE_W-1:0] i_inj_mask,
    // sum write (WS)
    output logic [R-1:0] o_swe,
    output logic o_sbank,
    output logic [HW-1:0] o_sentry,
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_swdata,
    output logic o_sfull,  // pg_last INT4 group
    // bank release (shadow model only)
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_bank_release,
    input logic i_bank_release_id,
    /* verilator lint_on UNUSEDSIGNAL */
    // read errors of the sum words (stage 7)
    output logic [CNT_W-1:0] o_ce_cnt,
    output logic o_ue,
    output logic [7:0] o_ue_idx,
    output logic [ACC_CHK-1:0] o_ue_syn,
    output logic o_ue_bank,
    output logic [EW-1:0] o_ue_entry,  // physical: e + E/2
    output logic o_busy
);

  localparam int unsigned FS = 4;  // first stage here
  localparam int unsigned SR = 5;  // sum read
  localparam int unsigned SS2 = 6;  // sum RAM output
  localparam int unsigned SS1 = 7;  // sum decode
  localparam int unsigned F1 = 8;  // fadd stage 1
  localparam int unsigned WS = 10;  // sum write

  typedef logic [R-1:0][L-1:0][PW-1:0] entry_t;
  typedef logic [R-1:0][L-1:0][CODE_W-1:0] code_t;
  typedef logic [R-1:0] rmask_t;

  typedef struct packed {
    logic          bank;
    logic [HW-1:0] entry;
  } adr_t;
  typedef struct packed {
    adr_t   adr;
    logic   fp;
    logic   pg_last;
    rmask_t pres;
  } fld_t;

  logic [WS:FS] vld;  // stage holds an INT4 group
  logic [WS:FS] fold;  // ... that folds
  fld_t         fld                               [FS:WS];
  logic [WS:SR] vld_r;
  logic [WS:SR] fold_r;
  fld_t         fld_r                             [SR:WS];

  assign vld[FS]           = i_f4_vld;
  assign fold[FS]          = i_f4_fold;
  assign fld[FS].adr.bank  = i_f4_bank;
  assign fld[FS].adr.entry = i_f4_entry;
  assign fld[FS].fp        = i_f4_fp;
  assign fld[FS].pg_last   = i_f4_pg_last;
  assign fld[FS].pres      = i_f4_pres;
  assign vld[WS:SR]        = vld_r;
  assign fold[WS:SR]       = fold_r;
  for (genvar k = SR; k <= WS; k++) begin : g_fld
    assign fld[k] = fld_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r  <= '0;
      fold_r <= '0;
    end else begin
      for (int unsigned k = SR; k <= WS; k++) begin
        vld_r[k]  <= vld[k-1] && !i_flush;
        fold_r[k] <= fold[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = SR; k <= WS; k++) begin
      if (vld[k-1]) begin
        fld_r[k] <= fld[k-1];
      end
    end
  end

  // Rows of the same entry that two folding stages both use.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rmask_t rows_match(input logic ua, input fld_t a, input logic ub,
                                        input fld_t b);
    return (ua && ub && (a.adr == b.adr)) ? (a.pres & b.pres) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ smul per row and lane
  // t poison: the partial's poison (INT32 at stage 4, binary32 at stage 5) OR the scale
  // record's, delayed with the product.
  logic [R-1:0][L-1:0][31:0] t;
  logic [R-1:0][L-1:0]       pp5_r;  // INT32 partial poison at stage 5
  logic [R-1:0][L-1:0]       tp_r                                      [SS2:F1];
  logic [R-1:0][ 15:0]       sc6_r;  // scale record at stage 6
  logic                      scp6_r;

  for (genvar r = 0; r < R; r++) begin : g_row
    for (genvar p = 0; p < L; p++) begin : g_lane
      ri_acc_smul u_smul (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en_a (fold[FS] && !fld[FS].fp),
          .i_int  (i_p_int[r][p][ACC_DW-1:0]),
          .i_en_b (fold[SR]),
          .i_fp   (fld[SR].fp),
          .i_flt  (i_p_fp[r][p][ACC_DW-1:0]),
          .i_en_c (fold[SS2]),
          .i_scale(sc6_r[r]),
          .i_en_d (fold[SS1]),
          .o_t    (t[r][p])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold[FS]) begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          pp5_r[r][p] <= i_p_int[r][p][ACC_DW];
        end
      end
    end
    if (fold[SR]) begin
      sc6_r  <= i_s5_scale;
      scp6_r <= i_s5_scp;
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          tp_r[SS2][r][p] <= fld[SR].fp ? i_p_fp[r][p][ACC_DW] : pp5_r[r][p];
        end
      end
    end
    if (fold[SS2]) begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          tp_r[SS1][r][p] <= tp_r[SS2][r][p] | scp6_r;
        end
      end
    end
    if (fold[SS1]) begin
      tp_r[F1] <= tp_r[SS1];
    end
  end

  // ------------------------------------------------------------ write stage values
  entry_t snew;  // adder output (stage WS)
  code_t  wcode;  // encoded, before injection
  code_t  wl_code_r;  // last cycle's written sum words
  logic   wl_vld_r;
  fld_t   wl_fld_r;
  logic   w_vld;  // the write stage writes sum rows

  assign w_vld = fold[WS] && (fld[WS].pres != '0);

  for (genvar w = 0; w < NW; w++) begin : g_enc
    logic [ACC_CHK-1:0] chk;
    ri_secded_enc #(
        .DW(PW)
    ) u_enc (
        .i_data (snew[w/L][w%L]),
        .o_check(chk)
    );
    assign wcode[w/L][w%L] = {chk, snew[w/L][w%L]};
  end

  // ------------------------------------------------------------ stage 5: sum read
  rmask_t sev6_r;  // sum valid bits sampled at the read

  always_ff @(posedge i_clk) begin
    if (fold[SR]) begin
      sev6_r <= i_s5_sev;
    end
  end

  // ------------------------------------------------------------ stage 6: RAM output
  code_t  rdq_nxt;
  code_t  rdq_r;
  rmask_t rdq_fwd_nxt;
  rmask_t rdq_fwd_r;
  rmask_t rdq_ev_r;
  rmask_t m_w2;
  rmask_t m_l2;

  assign m_w2 = rows_match(w_vld, fld[WS], fold[SS2], fld[SS2]);
  assign m_l2 = rows_match(wl_vld_r, wl_fld_r, fold[SS2], fld[SS2]);

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      rdq_nxt[r]     = i_rdata[fld[SS2].adr.bank][r];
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
      .i_en     (fold[SS2]),
      .i_test_en(i_test_en),
      .o_gclk   (rdq_gclk)
  );

  always_ff @(posedge rdq_gclk) begin
    if (fold[SS2]) begin
      rdq_r     <= rdq_nxt;
      rdq_fwd_r <= rdq_fwd_nxt;
      rdq_ev_r  <= sev6_r | rdq_fwd_nxt;  // a sum once written stays valid
    end
  end

  // ------------------------------------------------------------ stage 7: decode
  entry_t dec_word;
  entry_t dec_nxt;
  entry_t dec_r;
  rmask_t dec_ev_r;
  rmask_t m_w1;
  rmask_t m_f1;  // the fold in adder stage 2 writes these rows next cycle
  rmask_t dec_en;
  logic   ue_nxt;
  logic   ue8_r;
  rmask_t m2_r;

  assign m_w1   = rows_match(w_vld, fld[WS], fold[SS1], fld[SS1]);
  assign m_f1   = rows_match(fold[SS1], fld[SS1], fold[F1+1], fld[F1+1]);
  assign dec_en = (fold[SS1] ? fld[SS1].pres : '0) & rdq_ev_r & ~rdq_fwd_r & ~m_w1 & ~m_f1;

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
  assign o_ue_bank  = fld[SS1].adr.bank;
  assign o_ue_entry = {1'b1, fld[SS1].adr.entry};

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      dec_nxt[r] = m_w1[r] ? snew[r] : dec_word[r];
    end
  end

  logic dec_gclk;
  ri_clk_gate u_cg_dec (
      .i_clk    (i_clk),
      .i_en     (fold[SS1]),
      .i_test_en(i_test_en),
      .o_gclk   (dec_gclk)
  );

  always_ff @(posedge dec_gclk) begin
    if (fold[SS1]) begin
      dec_r    <= dec_nxt;
      dec_ev_r <= rdq_ev_r | m_w1;
      ue8_r    <= ue_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2_r <= '0;
    end else begin
      m2_r <= i_flush ? '0 : m_f1;
    end
  end

  // ------------------------------------------------------------ stage 8: accumulate
  // One forwarding mux in front of the two-stage adder per row: the sum loop.
  entry_t                old_s;
  logic                  a_en;
  logic                  add_gclk;
  logic   [R-1:0][L-1:0] sp_r     [2];  // sum poison through the adder

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (m2_r[r]) begin
          old_s[r][p] = snew[r][p];
        end else if (dec_ev_r[r]) begin
          old_s[r][p] = dec_r[r][p];
        end else begin
          old_s[r][p] = '0;  // never folded: +0.0
        end
      end
    end
  end

  assign a_en = fold[F1] || fold[F1+1];

  ri_clk_gate u_cg_add (
      .i_clk    (i_clk),
      .i_en     (a_en),
      .i_test_en(i_test_en),
      .o_gclk   (add_gclk)
  );

  for (genvar r = 0; r < R; r++) begin : g_add
    for (genvar p = 0; p < L; p++) begin : g_lane
      ri_fp32_add #(
          .STAGES(2)
      ) u_add (
          .i_clk(add_gclk),
          .i_en (a_en),
          .i_a  (old_s[r][p][ACC_DW-1:0]),
          .i_b  (t[r][p]),
          .o_sum(snew[r][p][ACC_DW-1:0])
      );
      assign snew[r][p][ACC_DW] = sp_r[1][r][p];
    end
  end

  always_ff @(posedge add_gclk) begin
    if (a_en) begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          sp_r[0][r][p] <= old_s[r][p][ACC_DW] | tp_r[F1][r][p];
        end
      end
      sp_r[1] <= sp_r[0];
    end
  end

  // ------------------------------------------------------------ stage 10: write
  always_comb begin
    o_swdata = wcode;
    if (i_inj) begin
      o_swdata[0][0] = wcode[0][0] ^ i_inj_mask;
    end
  end
  assign o_swe    = w_vld ? fld[WS].pres : '0;
  assign o_sbank  = fld[WS].adr.bank;
  assign o_sentry = fld[WS].adr.entry;
  assign o_sfull  = vld[WS] && fld[WS].pg_last;
  assign o_row0   = w_vld && fld[WS].pres[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wl_vld_r <= 1'b0;
    end else begin
      wl_vld_r <= w_vld && !i_flush;
    end
  end

  logic wl_gclk;
  ri_clk_gate u_cg_wl (
      .i_clk    (i_clk),
      .i_en     (w_vld),
      .i_test_en(i_test_en),
      .o_gclk   (wl_gclk)
  );

  always_ff @(posedge wl_gclk) begin
    if (w_vld) begin
      wl_code_r <= wcode;
      wl_fld_r  <= fld[WS];
    end
  end

  assign o_busy = (vld_r != '0);

  // ------------------------------------------------------------ parameter checks
  if (E < 4) begin : g_bad_e
    $error("ri_acc_fold: an INT4 bank needs at least two logical entries");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------- shadow of the sum words
  // The last value written to every sum row; the old sum of every present row at stage 8
  // must equal it (or this cycle's write of it), whatever path forwarding took.
  entry_t                sh_r   [E];
  logic   [E-1:0][R-1:0] sh_v_r;
  entry_t                sh_exp;
  rmask_t                sh_bad;
  logic   [ HW:0]        sh_iu;
  logic   [ HW:0]        sh_iw;

  assign sh_iu = {fld[F1].adr.bank, fld[F1].adr.entry};
  assign sh_iw = {fld[WS].adr.bank, fld[WS].adr.entry};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sh_v_r <= '0;
    end else begin
      if (w_vld) begin
        sh_v_r[sh_iw] <= sh_v_r[sh_iw] | fld[WS].pres;
      end
      if (i_bank_release) begin
        for (int unsigned e = 0; e < E / 2; e++) begin
          sh_v_r[{i_bank_release_id, HW'(e)}] <= '0;
        end
      end
    end
    for (int unsigned r = 0; r < R; r++) begin
      if (o_swe[r]) begin
        sh_r[sh_iw][r] <= snew[r];
      end
    end
  end

  always_comb begin
    sh_bad = '0;
    for (int unsigned r = 0; r < R; r++) begin
      if (o_swe[r] && sh_iw == sh_iu) begin
        sh_exp[r] = snew[r];
      end else if (sh_v_r[sh_iu][r]) begin
        sh_exp[r] = sh_r[sh_iu][r];
      end else begin
        sh_exp[r] = '0;
      end
      if (fld[F1].pres[r] && (old_s[r] != sh_exp[r])) begin
        sh_bad[r] = 1'b1;
      end
    end
  end

  a_fwd_shadow_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fold[F1] && !ue8_r) |-> (sh_bad == '0))
  else
    $error(
        "ri_acc_fold: fold of bank %0d entry %0d rows %b missed a sum write",
        fld[F1].adr.bank,
        fld[F1].adr.entry,
        sh_bad
    );

  // Two folds of one (bank, entry) are never in consecutive cycles (the scheduler issues
  // no group of the entry in the cycle after a gend group).
  a_gend_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fold[SR] && fold[SR+1]) |-> (fld[SR].adr != fld[SR+1].adr))
  else
    $error(
        "ri_acc_fold: folds of bank %0d entry %0d in consecutive cycles",
        fld[SR].adr.bank,
        fld[SR].adr.entry
    );

  for (genvar k = SR; k <= WS; k++) begin : g_a_rel
    a_release_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && vld[k]) |-> (fld[k].adr.bank != i_bank_release_id))
    else $error("ri_acc_fold: bank %0d released with a group in stage %0d", i_bank_release_id, k);
  end

  c_sfwd_loop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fold[F1] && (m2_r != '0));
  c_sfwd_dec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fold[SS1] && (m_w1 != '0));
  c_sfwd_ram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fold[SS2] && (m_w2 != '0));
  c_sfwd_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fold[SS2] && ((m_l2 & ~m_w2) != '0));
`endif

endmodule
