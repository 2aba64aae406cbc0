// ri_acc_ctl: control of the accumulator shared by its lane slices. It forms the group
// at stage 0 of the read-modify-write pipeline (an INT8 group in its port cycle, a BF16 or
// FP8 group PRE = BRED_LAT - U cycles after its group cycle, through a delay line), reads the
// group's entry in the RAMs in that cycle and looks up the entry's row valid bits; every
// lane slice (ri_acc_lane) takes the same stage-0 group. For an INT4 gend group it carries
// the entry and scale record to stage 5, reads the sums there (upper RAM half) and looks
// up their valid bits. Bank state: one valid bit per row of every physical entry, cleared
// for the whole bank at allocation (i_bank_release, flush), set by the partial and sum
// writes and cleared by an INT4 emptying (from lane slice 0, which every slice repeats);
// the full flag of each bank, set by the full strobe of the pg_last group (i_wfull, or
// i_sfull for an INT4 layer, which also marks the bank INT4) and cleared by the release.
// The drain request maps an INT4 bank's entry e to physical e + E/2 and looks up its bits.
// Latency: stage-0 and stage-5 outputs and look-ups are combinational from the ports and
// registers; o_bank_full rises the cycle after the full strobe. No handshake. The valid
// bits run on a gated clock.
module ri_acc_ctl
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned S   = CFG.NUM_SLOTS,
    localparam int unsigned R   = ACC_ROWS,
    localparam int unsigned E   = acc_entries(CFG),
    localparam int unsigned EW  = acc_entry_w(CFG),
    localparam int unsigned HW  = EW - 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,          // clock-gate test enable
    input  logic                i_flush,
    // group information in its port cycle
    input  logic                i_int_valid,        // INT8 group
    input  logic                i_bf_valid,         // BF16 or FP8 cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  grp_t                i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ S-1:0]       i_slot_valid,
    input  logic [ S-1:0][ 1:0] i_row,
    // group at stage 0, to every lane slice
    output logic                o_s0_vld,
    output logic                o_s0_upd,
    output logic                o_s0_bank,
    output logic [EW-1:0]       o_s0_entry,
    output logic                o_s0_pg_last,
    output logic                o_s0_fp,
    output logic                o_s0_int4,
    output logic                o_s0_gend,          // INT4 gend: folds the entry
    output logic [ R-1:0]       o_s0_rmask,
    output logic [ R-1:0]       o_s0_ev,            // row valid bits of its entry
    // RAM read of the update path (stage 0)
    output logic                o_upd_re,
    output logic                o_upd_bank,
    output logic [EW-1:0]       o_upd_entry,
    // INT4 fold at stage 5: sum read, scale record, sum valid bits
    output logic                o_sum_re,
    output logic                o_sum_bank,
    output logic [HW-1:0]       o_sum_entry,
    output logic [ R-1:0][15:0] o_s5_scale,
    output logic                o_s5_scp,
    output logic [ R-1:0]       o_s5_sev,
    // write stages of lane slice 0
    input  logic [ R-1:0]       i_we,
    input  logic                i_wclr,             // the entry's partials become empty
    input  logic                i_wbank,
    input  logic [EW-1:0]       i_wentry,
    input  logic                i_wfull,
    input  logic [ R-1:0]       i_swe,              // sum rows written
    input  logic                i_sbank,
    input  logic [HW-1:0]       i_sentry,
    input  logic                i_sfull,            // an INT4 pg_last group (bank i_sbank)
    // bank state
    output logic [   1:0]       o_bank_full,
    input  logic                i_bank_release,
    input  logic                i_bank_release_id,
    // drain request look-up
    input  logic                i_drain_valid,
    input  logic                i_drain_bank,
    input  logic [EW-1:0]       i_drain_entry,
    output logic [EW-1:0]       o_drn_entry,        // physical: e + E/2 in an INT4 bank
    output logic [ R-1:0]       o_drn_ev,
    output logic                o_busy              // a BF16 group in the delay line
);

  localparam int unsigned RED_LAT = (clog2(S) + 1) / 2;
  localparam int unsigned U = (RED_LAT > 3) ? RED_LAT : 3;
  localparam int unsigned BRED_LAT = ACC_BRED_LAT;
  localparam int unsigned PRE = BRED_LAT - U;  // BF16 delay in front of stage 0

  localparam int unsigned SR = 5;  // stage of the INT4 sum read

  typedef struct packed {
    logic               bank;
    logic [EW-1:0]      entry;
    logic               pg_last;
    logic               fp;
    logic               int4;
    logic               gend;
    logic               scp;
    logic [R-1:0][15:0] scale;
    logic [R-1:0]       rmask;
  } s0_t;

  // ------------------------------------------------------------ BF16 group strobe
  localparam int unsigned NQ = (S / 4 == 1) ? 1 : S / 8;
  logic               bf_grp;
  logic [NQ-1:0]      bf_qv;
  logic [NQ-1:0][1:0] bf_qrow;
  logic [ R-1:0]      bf_rmask;

  ri_acc_bgrp #(
      .S(S)
  ) u_bgrp (
      .i_valid     (i_bf_valid),
      .i_fp8       (i_grp.fp8),
      .i_marker    (i_grp.marker),
      .i_qlast     (i_grp.qlast),
      .i_slot_valid(i_slot_valid),
      .i_row       (i_row),
      .o_grp       (bf_grp),
      .o_qv        (bf_qv),
      .o_qrow      (bf_qrow),
      .o_rmask     (bf_rmask)
  );

  logic unused_bgrp;
  assign unused_bgrp = ^{bf_qv, bf_qrow};

  // ------------------------------------------------------------ stage 0
  s0_t            in_fld;
  logic [PRE-1:0] pv_r;  // BF16 delay line in front of stage 0
  logic [PRE-1:0] pu_r;
  s0_t            pf_r                                         [PRE];
  s0_t            s0;

  assign in_fld.bank    = i_grp.bank;
  assign in_fld.entry   = i_grp.entry[EW-1:0];
  assign in_fld.pg_last = i_grp.pg_last;
  assign in_fld.fp      = 1'b1;
  assign in_fld.int4    = i_grp.int4;
  assign in_fld.gend    = i_grp.int4 && i_grp.gend;
  assign in_fld.scp     = i_grp.sc_poison;
  assign in_fld.scale   = i_grp.scale;
  assign in_fld.rmask   = i_grp.marker ? '0 : bf_rmask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pv_r <= '0;
      pu_r <= '0;
    end else begin
      pv_r[0] <= bf_grp && !i_flush;
      pu_r[0] <= bf_grp && (!i_grp.marker || in_fld.gend) && !i_flush;
      for (int unsigned k = 1; k < PRE; k++) begin
        pv_r[k] <= pv_r[k-1] && !i_flush;
        pu_r[k] <= pu_r[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bf_grp) begin
      pf_r[0] <= in_fld;
    end
    for (int unsigned k = 1; k < PRE; k++) begin
      if (pv_r[k-1]) begin
        pf_r[k] <= pf_r[k-1];
      end
    end
  end

  // An INT8 group in its port cycle writes every row of its entry.
  always_comb begin
    s0 = pf_r[PRE-1];
    if (!pv_r[PRE-1]) begin
      s0.bank    = i_grp.bank;
      s0.entry   = i_grp.entry[EW-1:0];
      s0.pg_last = i_grp.pg_last;
      s0.fp      = 1'b0;
      s0.int4    = in_fld.int4;
      s0.gend    = in_fld.gend;
      s0.scp     = in_fld.scp;
      s0.scale   = in_fld.scale;
      s0.rmask   = i_grp.marker ? '0 : '1;
    end
  end

  // A gend group of an INT4 layer folds even without products (the null tile's group).
  assign o_s0_vld     = i_int_valid || pv_r[PRE-1];
  assign o_s0_upd     = (i_int_valid && (!i_grp.marker || in_fld.gend)) || pu_r[PRE-1];
  assign o_s0_bank    = s0.bank;
  assign o_s0_entry   = s0.entry;
  assign o_s0_pg_last = s0.pg_last;
  assign o_s0_fp      = s0.fp;
  assign o_s0_int4    = s0.int4;
  assign o_s0_gend    = s0.gend;
  assign o_s0_rmask   = s0.rmask;
  assign o_upd_re     = o_s0_upd;
  assign o_upd_bank   = s0.bank;
  assign o_upd_entry  = s0.entry;
  assign o_busy       = (pv_r != '0);

  // ------------------------------------------------------------ INT4 sum read
  // The folding groups' entry and scale record travel to stage SR, where the sum words
  // (physical entry e + E/2, the upper RAM half) are read; the slices register the scale.
  typedef struct packed {
    logic               bank;
    logic [HW-1:0]      entry;
    logic               scp;
    logic [R-1:0][15:0] scale;
  } sl_t;
  logic [SR:0] sl_v;
  logic [SR:1] sl_v_r;
  sl_t         sl     [SR+1];
  sl_t         sl_r   [SR+1];

  assign sl_v[0]     = o_s0_upd && s0.gend;
  assign sl[0].bank  = s0.bank;
  assign sl[0].entry = s0.entry[HW-1:0];
  assign sl[0].scp   = s0.scp;
  assign sl[0].scale = s0.scale;
  assign sl_v[SR:1]  = sl_v_r;
  for (genvar k = 1; k <= SR; k++) begin : g_sl
    assign sl[k] = sl_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl_v_r <= '0;
    end else begin
      for (int unsigned k = 1; k <= SR; k++) begin
        sl_v_r[k] <= sl_v[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 1; k <= SR; k++) begin
      if (sl_v[k-1]) begin
        sl_r[k] <= sl[k-1];
      end
    end
  end

  assign o_sum_re    = sl_v[SR];
  assign o_sum_bank  = sl[SR].bank;
  assign o_sum_entry = sl[SR].entry;
  assign o_s5_scale  = sl[SR].scale;
  assign o_s5_scp    = sl[SR].scp;

  // ------------------------------------------------------------ bank state
  logic [1:0][E-1:0][R-1:0] ev_r;  // row valid bits per entry
  logic [1:0]               full_r;  // bank full flags
  logic [1:0]               int4_r;  // the bank's pixel group is of an INT4 layer

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      int4_r <= '0;
    end else if (i_flush) begin
      // Flush discards the contents of both banks: they return to the allocated state.
      full_r <= '0;
    end else begin
      if (i_wfull) begin
        full_r[i_wbank] <= 1'b1;
        int4_r[i_wbank] <= 1'b0;
      end
      if (i_sfull) begin
        full_r[i_sbank] <= 1'b1;
        int4_r[i_sbank] <= 1'b1;
      end
      if (i_bank_release) begin
        full_r[i_bank_release_id] <= 1'b0;
      end
    end
  end

  // The valid bits change only on reset, flush, a write or a release: clock-gated.
  logic ev_en;
  logic ev_gclk;
  assign ev_en = !i_rst_n || i_flush || (i_we != '0) || i_wclr || (i_swe != '0) || i_bank_release;
  ri_clk_gate u_cg_ev (
      .i_clk    (i_clk),
      .i_en     (ev_en),
      .i_test_en(i_test_en),
      .o_gclk   (ev_gclk)
  );

  always_ff @(posedge ev_gclk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else if (i_flush) begin
      ev_r <= '0;
    end else begin
      if (i_wclr) begin
        ev_r[i_wbank][i_wentry] <= '0;
      end else if (i_we != '0) begin
        ev_r[i_wbank][i_wentry] <= ev_r[i_wbank][i_wentry] | i_we;
      end
      if (i_swe != '0) begin
        ev_r[i_sbank][{1'b1, i_sentry}] <= ev_r[i_sbank][{1'b1, i_sentry}] | i_swe;
      end
      if (i_bank_release) begin
        ev_r[i_bank_release_id] <= '0;
      end
    end
  end

  // Look-ups read the registers, before this cycle's write (the forwarding network of the
  // lane slices covers the write of the same cycle).
  assign o_s0_ev     = ev_r[s0.bank][s0.entry];
  assign o_s5_sev    = ev_r[sl[SR].bank][{1'b1, sl[SR].entry}];
  assign o_drn_entry = int4_r[i_drain_bank] ? {1'b1, i_drain_entry[HW-1:0]} : i_drain_entry;
  assign o_drn_ev    = ev_r[i_drain_bank][o_drn_entry];
  assign o_bank_full = full_r;

  // ------------------------------------------------------------ parameter checks
  if (U != 3 || BRED_LAT <= U) begin : g_bad_u
    $error("ri_acc_ctl: built for U = 3 and BF16 quad sums after U");
  end
  if (EW > 8) begin : g_bad_ew
    $error("ri_acc_ctl: entry index wider than grp_t.entry");
  end

`ifndef SYNTHESIS
  // One operand type in the pipeline at a time: the command processor starts a command
  // only with the update path empty (the previous command's bank may still drain).
  a_no_mix_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_int_valid && pv_r[PRE-1]))
  else $error("ri_acc_ctl: INT8 and BF16 groups enter in the same cycle");
  // No update or marker to a full bank; no release while a BF16 group of it enters.
  a_no_update_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_int_valid || bf_grp) |-> !full_r[i_grp.bank])
  else $error("ri_acc_ctl: group for full bank %0d", i_grp.bank);
  for (genvar k = 0; k < PRE; k++) begin : g_a_pre
    a_release_pre :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && pv_r[k]) |-> (pf_r[k].bank != i_bank_release_id))
    else $error("ri_acc_ctl: bank %0d released with a BF16 group entering", i_bank_release_id);
  end
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_int_valid || bf_grp) && (!i_grp.marker || in_fld.gend)) |->
      (32'(in_fld.entry) < (i_grp.int4 ? E / 2 : E)))
  else $error("ri_acc_ctl: entry %0d beyond the bank (or its half for INT4)", i_grp.entry);
  a_drain_int4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_drain_valid && int4_r[i_drain_bank]) |-> (32'(i_drain_entry) < E / 2))
  else $error("ri_acc_ctl: drain of entry %0d of an INT4 bank", i_drain_entry);
  // The partial and sum writes of one cycle address the two halves (INT4 partials are in
  // the lower half); the full strobes of one cycle are of one layer kind.
  a_wr_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_swe != '0) |-> !(((i_we != '0) || i_wclr) && i_wentry[EW-1]))
  else $error("ri_acc_ctl: partial and sum writes in the same RAM half");
  a_full_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wfull && i_sfull))
  else $error("ri_acc_ctl: full strobes of both layer kinds in one cycle");
  for (genvar k = 1; k <= SR; k++) begin : g_a_sl
    a_release_sl :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && sl_v[k]) |-> (sl[k].bank != i_bank_release_id))
    else $error("ri_acc_ctl: bank %0d released with a fold in stage %0d", i_bank_release_id, k);
  end
`endif

endmodule
