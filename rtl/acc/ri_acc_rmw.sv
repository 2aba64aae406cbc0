// ri_acc_rmw: accumulator read-modify-write pipeline with forwarding, per-entry valid
// bits, bank-full flags and error injection. One group enters per cycle at stage 0 and
// is never stalled. Stages, with U = max(RED_LAT, 3) and W = U + 1:
//   U-3  RAM read of the group's entry; valid bit sampled
//   U-2  RAM output, replaced by a forwarded write word; registered (no decode yet)
//   U-1  SECDED decode of the registered word, replaced by the write-stage value
//   U    old value (adder-loop forward or decoded word or zero) + row sums
//   W    SECDED encode, optional injection, RAM write, valid bit set, bank full
// Forwarding: a write of the same entry in cycle W is taken by the group at U (adder
// loop), U-1 (into the decode register), U-2 (into the RAM output register); the write
// of the cycle before, which the RAM read of the same cycle missed, is kept one more
// cycle (last-write register) for the group at U-2. Every update therefore sees every
// earlier one. Marker groups read and write nothing but set the bank full flag at W.
// Latency: a group's write happens W cycles after it enters. No handshake.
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
    input logic i_flush,
    // register fields: error injection
    input logic i_inj_arm,
    input logic i_inj_every,
    input logic i_inj_acc,  // inj_target == INJ_ACC
    input logic [CODE_W-1:0] i_inj_mask,
    // group entering the pipeline (stage 0)
    input logic i_valid,
    input logic i_marker,
    input logic i_bank,
    input logic [EW-1:0] i_entry,
    input logic i_pg_last,
    input logic i_dtype,
    // row sums from the reduction network (stage RED_LAT)
    input logic i_sum_valid,
    input logic [R-1:0][L-1:0][31:0] i_sum,
    input logic [R-1:0][L-1:0] i_sum_poison,
    // storage
    output logic o_upd_re,
    output logic o_upd_bank,
    output logic [EW-1:0] o_upd_entry,
    input logic [1:0][R-1:0][L-1:0][CODE_W-1:0] i_rdata,
    output logic o_we,
    output logic o_wbank,
    output logic [EW-1:0] o_wentry,
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wdata,
    // bank state
    output logic [1:0][E-1:0] o_entry_valid,
    output logic [1:0] o_bank_full,
    input logic i_bank_release,
    input logic i_bank_release_id,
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
  localparam int unsigned WS = U + 1;  // write stage
  localparam int unsigned RS = U - 3;  // read stage
  localparam int unsigned PW = ACC_DW + 1;

  typedef logic [R-1:0][L-1:0][PW-1:0] entry_t;  // {poison, data} per word
  typedef logic [R-1:0][L-1:0][CODE_W-1:0] code_t;

  // Group information per stage: valid and update flags are control state (reset); the
  // address fields are datapath (loaded with the valid flag).
  typedef struct packed {
    logic          bank;
    logic [EW-1:0] entry;
  } adr_t;
  typedef struct packed {
    adr_t adr;
    logic pg_last;
    logic dtype;    // carried for the FP32 accumulate path
  } fld_t;

  logic [WS:0] vld;  // stage holds a group (update or marker)
  logic [WS:0] upd;  // stage holds an update (not a marker)
  fld_t        fld                                            [WS+1];

  logic [WS:1] vld_r;
  logic [WS:1] upd_r;
  fld_t        fld_r                                          [WS+1];

  // ------------------------------------------------------------ group pipeline
  assign vld[0]           = i_valid;
  assign upd[0]           = i_valid && !i_marker;
  assign fld[0].adr.bank  = i_bank;
  assign fld[0].adr.entry = i_entry;
  assign fld[0].pg_last   = i_pg_last;
  assign fld[0].dtype     = i_dtype;
  assign vld[WS:1]        = vld_r;
  assign upd[WS:1]        = upd_r;
  for (genvar k = 1; k <= WS; k++) begin : g_fld
    assign fld[k] = fld_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
      upd_r <= '0;
    end else begin
      for (int unsigned k = 1; k <= WS; k++) begin
        vld_r[k] <= vld[k-1] && !i_flush;
        upd_r[k] <= upd[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 1; k <= WS; k++) begin
      if (vld[k-1]) begin
        fld_r[k] <= fld[k-1];
      end
    end
  end

  // Same entry of the same bank, both stages holding updates.
  function automatic logic same_entry(input logic ua, input adr_t a, input logic ub, input adr_t b);
    return ua && ub && (a == b);
  endfunction

  // ------------------------------------------------------------ row sums, delayed to U
  entry_t sum_u;
  logic   sum_vld_u;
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

  // ------------------------------------------------------------ bank state
  logic [1:0][E-1:0] ev_r;  // entry valid bits
  logic [1:0]        full_r;  // bank full flags
  logic              w_en;  // write stage writes its entry
  logic              w_pg_last;  // write stage completes its bank

  assign w_en      = upd[WS];
  assign w_pg_last = vld[WS] && fld[WS].pg_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r   <= '0;
      full_r <= '0;
    end else if (i_flush) begin
      // Flush discards the contents of both banks: they return to the allocated state.
      ev_r   <= '0;
      full_r <= '0;
    end else begin
      if (w_en) begin
        ev_r[fld[WS].adr.bank][fld[WS].adr.entry] <= 1'b1;
      end
      if (w_pg_last) begin
        full_r[fld[WS].adr.bank] <= 1'b1;
      end
      if (i_bank_release) begin
        ev_r[i_bank_release_id]   <= '0;
        full_r[i_bank_release_id] <= 1'b0;
      end
    end
  end
  assign o_entry_valid = ev_r;
  assign o_bank_full   = full_r;

  // ------------------------------------------------------------ stage RS: RAM read
  logic rd_ev;  // entry valid bit at the read

  assign o_upd_re    = upd[RS];
  assign o_upd_bank  = fld[RS].adr.bank;
  assign o_upd_entry = fld[RS].adr.entry;
  assign rd_ev       = ev_r[fld[RS].adr.bank][fld[RS].adr.entry];

  logic ev2_r;  // stage U-2: valid bit sampled at the read
  always_ff @(posedge i_clk) begin
    if (upd[RS]) begin
      ev2_r <= rd_ev;
    end
  end

  // ------------------------------------------------------------ write stage values
  entry_t wb_r;  // stage W: new entry value {poison, data}
  code_t  wcode;  // stage W: encoded new value, before injection
  code_t  wl_code_r;  // last cycle's written code word
  logic   wl_vld_r;
  adr_t   wl_adr_r;

  for (genvar w = 0; w < NW; w++) begin : g_enc
    logic [ACC_CHK-1:0] chk;
    ri_secded_enc #(
        .DW(PW)
    ) u_enc (
        .i_data (wb_r[w/L][w%L]),
        .o_check(chk)
    );
    assign wcode[w/L][w%L] = {chk, wb_r[w/L][w%L]};
  end

  // ------------------------------------------------------------ stage U-2: RAM output
  localparam int unsigned S2 = U - 2;
  code_t rdq_nxt;
  code_t rdq_r;
  logic  rdq_fwd_nxt;
  logic  rdq_fwd_r;  // word came from a forwarded write (clean, bypass errors)
  logic  rdq_ev_r;  // word holds a valid entry
  logic  m_w2;  // write stage writes this group's entry now
  logic  m_l2;  // the write of the read cycle, which the RAM missed

  assign m_w2 = same_entry(upd[WS], fld[WS].adr, upd[S2], fld[S2].adr);
  assign m_l2 = same_entry(wl_vld_r, wl_adr_r, upd[S2], fld[S2].adr);

  // The newest write wins: this cycle's write over the one of the read cycle.
  always_comb begin
    rdq_nxt     = i_rdata[fld[S2].adr.bank];
    rdq_fwd_nxt = 1'b0;
    if (m_w2) begin
      rdq_nxt     = wcode;
      rdq_fwd_nxt = 1'b1;
    end else if (m_l2) begin
      rdq_nxt     = wl_code_r;
      rdq_fwd_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd[S2]) begin
      rdq_r     <= rdq_nxt;
      rdq_fwd_r <= rdq_fwd_nxt;
      rdq_ev_r  <= ev2_r || rdq_fwd_nxt;
    end
  end

  // ------------------------------------------------------------ stage U-1: decode
  localparam int unsigned S1 = U - 1;
  entry_t dec_word;
  entry_t dec_nxt;
  entry_t dec_r;
  logic   dec_ev_r;
  logic   m_w1;  // write stage writes this group's entry now
  logic   m_u1;  // the group at U updates this entry: the adder loop replaces the word
  logic   dec_en;  // the decoded RAM word is used: report its errors
  logic   ue_nxt;
  logic   ue_u_r;  // stage U: an uncorrectable word was read (shadow check skips it)

  // A RAM word that a forwarded value replaces is not used, so its errors are not
  // reported: replaced now by the write stage (m_w1) or in the next cycle by the adder
  // loop (m_u1, the same compare that sets m1_r).
  assign m_w1   = same_entry(upd[WS], fld[WS].adr, upd[S1], fld[S1].adr);
  assign m_u1   = same_entry(upd[S1], fld[S1].adr, upd[U], fld[U].adr);
  assign dec_en = upd[S1] && rdq_ev_r && !rdq_fwd_r && !m_w1 && !m_u1;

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

  assign dec_nxt    = m_w1 ? wb_r : dec_word;

  always_ff @(posedge i_clk) begin
    if (upd[S1]) begin
      dec_r    <= dec_nxt;
      dec_ev_r <= rdq_ev_r || m_w1;
      ue_u_r   <= ue_nxt;
    end
  end

  // Adder-loop select for stage U, resolved one cycle early from registered fields: the
  // group now at U-1 reaches U when the group now at U reaches W.
  logic m1_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_r <= 1'b0;
    end else begin
      m1_r <= m_u1 && !i_flush;
    end
  end

  // ------------------------------------------------------------ stage U: accumulate
  entry_t old_u;
  entry_t new_u;

  // One forwarding mux and one 32-bit add per word: the INT32 accumulate loop.
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (m1_r) begin
          old_u[r][p] = wb_r[r][p];
        end else if (dec_ev_r) begin
          old_u[r][p] = dec_r[r][p];
        end else begin
          old_u[r][p] = '0;
        end
        new_u[r][p][ACC_DW-1:0] = old_u[r][p][ACC_DW-1:0] + sum_u[r][p][ACC_DW-1:0];
        new_u[r][p][ACC_DW]     = old_u[r][p][ACC_DW] | sum_u[r][p][ACC_DW];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd[U]) begin
      wb_r <= new_u;
    end
  end

  // ------------------------------------------------------------ stage W: write
  logic inj_used_r;  // single-shot injection already applied while armed
  logic inj_apply;
  logic inj_done_r;

  assign inj_apply = w_en && i_inj_arm && i_inj_acc && (i_inj_every || !inj_used_r);

  // Injection flips bits of the stored code word of word 0 (row 0, lane 0) only; the
  // forwarded copies stay clean.
  always_comb begin
    o_wdata = wcode;
    if (inj_apply) begin
      o_wdata[0][0] = wcode[0][0] ^ i_inj_mask;
    end
  end
  assign o_we     = w_en;
  assign o_wbank  = fld[WS].adr.bank;
  assign o_wentry = fld[WS].adr.entry;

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
      wl_vld_r <= w_en && !i_flush;
    end
  end
  assign o_inj_done = inj_done_r;

  always_ff @(posedge i_clk) begin
    if (w_en) begin
      wl_code_r <= wcode;
      wl_adr_r  <= fld[WS].adr;
    end
  end

  assign o_busy = |vld_r;

  // ------------------------------------------------------------ parameter checks
  if (EW > 8) begin : g_bad_ew
    $error("ri_acc_rmw: entry index wider than grp_t.entry");
  end
  if (CODE_W != 40) begin : g_bad_code
    $error("ri_acc_rmw: accumulator code word is not 40 bits");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------- shadow model of the banks
  // The last value written to every entry, kept outside the pipeline. The old value the
  // adder uses must equal it (or this cycle's write of the same entry), whatever path
  // forwarding took.
  entry_t           shadow_r   [2*E];
  logic   [2*E-1:0] shadow_v_r;
  entry_t           shadow_exp;
  logic   [   EW:0] sh_idx_u;
  logic   [   EW:0] sh_idx_w;

  assign sh_idx_u = {fld[U].adr.bank, fld[U].adr.entry};
  assign sh_idx_w = {fld[WS].adr.bank, fld[WS].adr.entry};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      shadow_v_r <= '0;
    end else begin
      if (w_en) begin
        shadow_v_r[sh_idx_w] <= 1'b1;
      end
      if (i_bank_release) begin
        for (int unsigned e = 0; e < E; e++) begin
          shadow_v_r[{i_bank_release_id, EW'(e)}] <= 1'b0;
        end
      end
    end
    if (w_en) begin
      shadow_r[sh_idx_w] <= wb_r;
    end
  end

  always_comb begin
    if (w_en && sh_idx_w == sh_idx_u) begin
      shadow_exp = wb_r;
    end else if (shadow_v_r[sh_idx_u]) begin
      shadow_exp = shadow_r[sh_idx_u];
    end else begin
      shadow_exp = '0;
    end
  end

  a_fwd_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (upd[U] && !ue_u_r) |-> (old_u == shadow_exp))
  else
    $error(
        "ri_acc_rmw: read-modify-write of bank %0d entry %0d missed an update",
        fld[U].adr.bank,
        fld[U].adr.entry
    );

  // Pipeline alignment: the row sums arrive with their group.
  a_sum_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_vld_u == vld[U])
  else $error("ri_acc_rmw: row sums and group information misaligned");

  // No update or marker to a full bank; no release while the bank is updated.
  a_no_update_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !full_r[i_bank])
  else $error("ri_acc_rmw: group for full bank %0d", i_bank);
  for (genvar k = 1; k <= WS; k++) begin : g_a_rel
    a_release_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && vld[k]) |-> (fld[k].adr.bank != i_bank_release_id))
    else $error("ri_acc_rmw: bank %0d released with a group in stage %0d", i_bank_release_id, k);
  end
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd[0] |-> (32'(i_entry) < E))
  else $error("ri_acc_rmw: entry %0d beyond the bank", i_entry);
  a_int8_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld[0] |-> (i_dtype == DT_INT8))
  else $error("ri_acc_rmw: BF16 group; the FP32 accumulate path is not built");

  // Forwarding cases, for coverage.
  c_fwd_loop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[U] && m1_r);
  c_fwd_dec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S1] && m_w1);
  c_fwd_ram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S2] && m_w2);
  c_fwd_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upd[S2] && m_l2 && !m_w2);
`endif

endmodule
