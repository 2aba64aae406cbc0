// ri_mac_top: NUM_SLOTS x NUM_LANES multiply array in MAC_LAT (3) pipeline stages.
// INT8 (i_dtype = DT_INT8): one signed 8x8 product per cell, sign-extended into the 32-bit
// product field. BF16 (DT_BF16): one BF16 MAC per four cells; BF16 slot j is slot index
// 4j, its weight in i_wt[4j], its activation in i_act[4j] (low byte) and i_act[4j+1] (high
// byte), its binary32 product (bmul) in o_prod[4j] with o_prod_poison[4j]; the other
// three indices of the slot give zero. The significand product is made by the multiplier
// of cell 4j (9 x 9 signed, serving INT8 and the significands), exponent and special
// cases by ri_mac_bf16. FP8 (i_fp8 with DT_INT8): one FP8 MAC per two cells; FP8 slot j is
// slot index 2j, its weight byte in i_wt[2j][7:0] (format i_wt_e5m2), its activation byte
// in i_act[2j] (format i_act_e5m2), its exact binary32 product (fmul8) in o_prod[2j]; index
// 2j+1 gives zero. The weight is decoded once per slot at the stage-1 weight registers (its
// significand in the register of slot 2j, sign and exponent in that of slot 2j+1), the
// significand product is made by the multiplier of cell 2j, the rest by ri_mac_fp8.
// Stage 1 registers the operands (one weight register per slot, one activation register
// per cell), stage 2 the products (a BF16 product in the stage-2 registers of cells 4j and
// 4j+1, an FP8 product in that of cell 2j), stage 3 the outputs. Inputs of cycle t appear
// at the outputs in cycle t + MAC_LAT; no handshake, no stall. Empty slots are
// operand-gated (no register of the slot is loaded) and give a zero, unpoisoned product.
// A product is poisoned when its weight or its activation is. The datapath registers run
// on a clock gated off (ri_clk_gate) while no operand is in flight.
module ri_mac_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES
) (
    input  logic                      i_clk,         // clock
    input  logic                      i_rst_n,       // synchronous reset, active low
    input  logic                      i_test_en,     // scan test: datapath clock on
    // operands (t0 + AWIN_SEL_LAT)
    input  logic                      i_valid,       // a group's operands
    input  logic                      i_dtype,       // DT_INT8 or DT_BF16, whole group
    input  logic                      i_fp8,         // FP8 operands (with DT_INT8)
    input  logic                      i_act_e5m2,    // FP8 activation format: 0 E4M3, 1 E5M2
    input  logic                      i_wt_e5m2,     // FP8 weight format: 0 E4M3, 1 E5M2
    input  logic [S-1:0]              i_slot_valid,  // slots carrying a weight
    input  logic [S-1:0][ 15:0]       i_wt,          // weights (INT8 in [7:0])
    input  logic [S-1:0]              i_wpoison,     // weight poison
    input  logic [S-1:0][L-1:0][ 7:0] i_act,         // activation bytes
    input  logic [S-1:0][L-1:0]       i_act_poison,  // activation poison
    // products (t0 + AWIN_SEL_LAT + MAC_LAT)
    output logic                      o_valid,       // products of a group
    output logic [S-1:0][L-1:0][31:0] o_prod,        // INT32 or binary32 products
    output logic [S-1:0][L-1:0]       o_prod_poison  // product poison
);

  localparam int unsigned INT8_W = 8;
  localparam int unsigned STAGES = 3;
  localparam int unsigned QUAD = 4;  // cells per BF16 MAC
  localparam int unsigned NB = S / QUAD;  // BF16 slots
  localparam int unsigned PAIR = 2;  // cells per FP8 MAC
  localparam int unsigned NF = S / PAIR;  // FP8 slots
  localparam int unsigned HALF_W = 16;  // an FP8 product is {BF16 encoding, 16'b0}
  localparam int unsigned FP8_SIG = 4;  // FP8 significand with its hidden bit
  localparam int unsigned WE_W = 7;  // FP8 weight exponent code (exponent + 111)
  // Exponent codes of the special FP8 weights (finite non-zero weights use 95..126).
  localparam logic [WE_W-1:0] W_ZERO = 7'd0;
  localparam logic [WE_W-1:0] W_NAN = 7'd1;
  localparam logic [WE_W-1:0] W_INF = 7'd127;

  // ---------------------------------------------------------------- parameter checks
  if (MAC_LAT != STAGES) begin : g_bad_lat
    $error("ri_mac_top: MAC_LAT must equal the three pipeline stages of the array");
  end
  if (S < QUAD || L < 1 || S % QUAD != 0) begin : g_bad_size
    $error("ri_mac_top: NUM_SLOTS must be a multiple of 4, NUM_LANES at least 1");
  end

  // ---------------------------------------------------------------- valid pipeline
  // Index k of the per-stage vectors describes the operands entering stage k + 1
  // (k = 0: the inputs). valid_r, bf16_r, fp8_r and slot_v_r run on the free clock
  // (reset); ae5_r (the FP8 activation format of stage 1) is control of the datapath.
  logic [STAGES-1:0]        valid_r;
  logic [STAGES-1:0]        bf16_r;
  logic [STAGES-1:0]        fp8_r;
  logic                     ae5_r;
  logic [STAGES-1:0][S-1:0] slot_v_r;
  logic [  STAGES:0][S-1:0] slot_v;  // INT8 meaning: slot index valid
  logic [  STAGES:0]        bf16_v;  // the stage holds a BF16 group
  logic [  STAGES:0]        fp8_v;  // the stage holds an FP8 group
  logic [STAGES-1:0][S-1:0] cell_ld;  // cell registers of the stage load
  logic                     gclk_en;
  logic                     gclk;

  always_comb begin
    slot_v[0] = i_valid ? i_slot_valid : '0;
    bf16_v[0] = i_valid && (i_dtype == DT_BF16);
    fp8_v[0]  = i_valid && (i_dtype == DT_INT8) && i_fp8;
    for (int k = 1; k <= STAGES; k++) begin
      slot_v[k] = slot_v_r[k-1];
      bf16_v[k] = bf16_r[k-1];
      fp8_v[k]  = fp8_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      bf16_r   <= '0;
      fp8_r    <= '0;
      slot_v_r <= '0;
    end else begin
      valid_r  <= {valid_r[STAGES-2:0], i_valid};
      bf16_r   <= {bf16_r[STAGES-2:0], bf16_v[0]};
      fp8_r    <= {fp8_r[STAGES-2:0], fp8_v[0]};
      slot_v_r <= {slot_v_r[STAGES-2:0], slot_v[0]};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fp8_v2;  // stage 2 needs no FP8 mode bit (the cells' enables are the slots')
  assign unused_fp8_v2 = fp8_v[2];
  /* verilator lint_on UNUSEDSIGNAL */

  // The activation format is read at stage 1 only (by the FP8 MACs).
  always_ff @(posedge i_clk) begin
    if (fp8_v[0]) begin
      ae5_r <= i_act_e5m2;
    end
  end

  always_comb begin
    o_valid = valid_r[STAGES-1];
  end

  // A cell loads for its own valid slot; in BF16 mode cell 4j+1 also loads for slot 4j
  // (high activation byte, high product half). Cells 4j+2 and 4j+3 stay idle in BF16. In
  // FP8 mode cell 2j+1 stays idle (its slot is never valid).
  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      for (int s = 0; s < S; s++) begin
        cell_ld[k][s] = slot_v[k][s];
        if (s % QUAD == 1 && bf16_v[k] && slot_v[k][s-1]) begin
          cell_ld[k][s] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- clock gate
  // The datapath registers load only in stages 1..3 of a group in flight: inputs with
  // i_valid, stage-1 and stage-2 contents with valid_r[0] and valid_r[1]. Their enables
  // (operand gating) are kept under the gated clock.
  assign gclk_en = i_valid || valid_r[0] || valid_r[1];

  ri_clk_gate u_cg (
      .i_clk    (i_clk),
      .i_en     (gclk_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------- slots and cells
  logic [ S-1:0][INT8_W-1:0]              wt_r;  // stage-1 weight, low byte
  logic [ S-1:0]                          wpoison_r;
  logic [ S-1:0]                          wt_ld;  // stage-1 weight register loads
  logic [ S-1:0][INT8_W-1:0]              wt_in;
  logic [ S-1:0][     L-1:0][ INT8_W-1:0] act_r;  // stage-1 activations (from the cells)
  logic [ S-1:0][     L-1:0]              act_poison_r;
  logic [ S-1:0][     L-1:0][       15:0] mul;  // stage-2 inputs of the cells' multipliers
  logic [ S-1:0][     L-1:0][       15:0] out_r;  // stage-3 registers (from the cells)
  logic [ S-1:0][     L-1:0]              out_poison_r;
  logic [ S-1:0][     L-1:0][       15:0] alt_prod;  // BF16 halves, FP8 products to the cells
  logic [ S-1:0][     L-1:0]              alt_poison;
  logic [ S-1:0][     L-1:0][       15:0] bf_prod;  // BF16 product halves
  logic [ S-1:0][     L-1:0][       15:0] f8_prod;  // FP8 products (BF16 encoding)
  logic [ S-1:0][     L-1:0][FP8_SIG-1:0] f8_xsig;  // FP8 activation significands
  logic [ S-1:0][     L-1:0][       31:0] i8_prod;  // INT8 products of the cells
  logic [ S-1:0][     L-1:0]              i8_poison;

  // Stage-1 weight registers, one per slot, shared by its NUM_LANES cells. In a BF16 group
  // slot 4j+1 loads a zero weight: its cells hold the high activation bytes, and a zero
  // weight keeps their INT8 multipliers from toggling (one AND per weight bit and slot
  // instead of operand isolation in every lane). In an FP8 group slot 2j loads the
  // weight's significand {0, 1, f} (zero for a zero, infinity or NaN) and slot 2j+1 its
  // sign and exponent code (w_code, below), decoded once per slot by ri_fp8_dec.
  logic [NF-1:0][INT8_W-1:0]              f8_wsig;
  logic [NF-1:0][INT8_W-1:0]              f8_wcode;

  for (genvar j = 0; j < NF; j++) begin : g_wdec
    logic [15:0] wbf;  // f8bf(w): zero, a normal value, infinity or the canonical NaN

    ri_fp8_dec #(
        .STAGES(0)
    ) u_wdec (
        .i_clk (i_clk),
        .i_en  (1'b0),
        .i_v   (i_wt[PAIR*j][INT8_W-1:0]),
        .i_e5m2(i_wt_e5m2),
        .o_bf  (wbf)
    );

    // Exponent code: biased BF16 exponent - 16 (95..126) for a finite non-zero weight,
    // W_ZERO for a zero, W_INF for an infinity, W_NAN for a NaN.
    always_comb begin
      logic [WE_W-1:0] code;
      logic            fin;
      fin  = (wbf[14:7] != '0) && (wbf[14:7] != '1);
      code = WE_W'(wbf[14:7] - 8'd16);
      if (wbf[14:7] == '0) begin
        code = W_ZERO;
      end else if (wbf[14:7] == '1) begin
        code = (wbf[6:0] == '0) ? W_INF : W_NAN;
      end
      f8_wsig[j]  = fin ? {5'b00001, wbf[6:4]} : '0;
      f8_wcode[j] = {wbf[15], code};
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wbf;
    assign unused_wbf = ^wbf[3:0];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_comb begin
    for (int s = 0; s < S; s++) begin
      wt_ld[s] = slot_v[0][s];
      wt_in[s] = i_wt[s][INT8_W-1:0];
      if (s % QUAD == 1 && bf16_v[0]) begin
        wt_ld[s] = slot_v[0][s-1];
        wt_in[s] = '0;
      end
      if (fp8_v[0]) begin
        if (s % PAIR == 0) begin
          wt_in[s] = f8_wsig[s/PAIR];
        end else begin
          wt_ld[s] = slot_v[0][s-1];
          wt_in[s] = f8_wcode[s/PAIR];
        end
      end
    end
  end

  for (genvar s = 0; s < S; s++) begin : g_slot
    localparam bit SIG = (s % QUAD == 0);  // this slot's cells make BF16 significands

    always_ff @(posedge gclk) begin
      if (wt_ld[s]) begin
        wt_r[s] <= wt_in[s];
        wpoison_r[s] <= i_wpoison[s] && !(s % QUAD == 1 && bf16_v[0])
            && !(s % PAIR == 1 && fp8_v[0]);
      end
    end

    for (genvar p = 0; p < L; p++) begin : g_lane
      ri_mac_cell #(
          .SIG(SIG)
      ) u_cell (
          .i_clk         (gclk),
          .i_ld_op       (cell_ld[0][s]),
          .i_ld_prod     (cell_ld[1][s]),
          .i_ld_out      (cell_ld[2][s]),
          .i_out_valid   (slot_v[3][s] && !bf16_v[3] && !fp8_v[3]),
          .i_sig         (bf16_v[1]),
          .i_fp8         (fp8_v[1] && (s % PAIR == 0)),
          .i_alt_sel     ((bf16_v[1] && (s % QUAD < 2)) || (fp8_v[1] && (s % PAIR == 0))),
          .i_alt_psel    (bf16_v[1] && (s % QUAD < 2)),
          .i_act         (i_act[s][p]),
          .i_act_poison  (i_act_poison[s][p]),
          .i_wt_r        (wt_r[s]),
          .i_wpoison_r   (wpoison_r[s]),
          .i_xsig        (f8_xsig[s][p]),
          .i_alt_prod    (alt_prod[s][p]),
          .i_alt_poison  (alt_poison[s][p]),
          .o_act_r       (act_r[s][p]),
          .o_act_poison_r(act_poison_r[s][p]),
          .o_mul         (mul[s][p]),
          .o_out_r       (out_r[s][p]),
          .o_out_poison_r(out_poison_r[s][p]),
          .o_prod        (i8_prod[s][p]),
          .o_poison      (i8_poison[s][p])
      );
    end
  end

  // ---------------------------------------------------------------- BF16 MACs
  // The significand product comes from the multiplier of cell 4j (9 x 9 signed, given the
  // significands {1, fraction}); the exponent, the special cases and the binary32 result
  // are assembled per lane by ri_mac_bf16 and stored as two halves in the stage-2
  // registers of cells 4j and 4j+1. The weight's decode is shared by the slot's lanes.
  for (genvar j = 0; j < NB; j++) begin : g_bf16
    localparam int unsigned S0 = QUAD * j;  // slot index of BF16 slot j
    localparam int unsigned EXP_W = 8;
    localparam int unsigned MAN_W = 7;
    logic [INT8_W-1:0] wt_hi_r;  // stage-1 weight, high byte (BF16 only)
    logic [ EXP_W-1:0] ew;
    logic              w_fz;
    logic              w_zero;
    logic              w_inf;
    logic              w_nan;
    logic [   EXP_W:0] w_exp1;

    always_ff @(posedge gclk) begin
      if (slot_v[0][S0] && bf16_v[0]) begin
        wt_hi_r <= i_wt[S0][15:INT8_W];
      end
    end

    // Weight decode, once per slot. A zero exponent is zero or subnormal: both read as zero.
    always_comb begin
      ew     = {wt_hi_r[MAN_W-1:0], wt_r[S0][MAN_W]};
      w_fz   = (wt_r[S0][MAN_W-1:0] == '0);
      w_zero = (ew == '0);
      w_inf  = (ew == '1) && w_fz;
      w_nan  = (ew == '1) && !w_fz;
      // ew + 1 as a ripple of half adders: an adder operator maps to a parallel-prefix
      // carry network, larger than this 9-bit chain (measured, see the unit chapter).
      begin
        logic c;
        c = 1'b1;
        for (int i = 0; i < EXP_W; i++) begin
          w_exp1[i] = ew[i] ^ c;
          c         = c & ew[i];
        end
        w_exp1[EXP_W] = c;
      end
    end

    for (genvar p = 0; p < L; p++) begin : g_lane
      logic [31:0] bp;
      /* verilator lint_off UNUSEDSIGNAL */  // bits [7:0] of a BF16 product are zero
      logic [ 7:0] unused_bp_lo;
      /* verilator lint_on UNUSEDSIGNAL */

      ri_mac_bf16 u_bf16 (
          .i_w_sign(wt_hi_r[INT8_W-1]),
          .i_w_exp1(w_exp1),
          .i_w_zero(w_zero),
          .i_w_inf (w_inf),
          .i_w_nan (w_nan),
          .i_x_hi  (act_r[S0+1][p]),
          .i_x_lo  (act_r[S0][p]),
          .i_sig   (mul[S0][p]),
          .o_p     (bp)
      );

      // Poison of the high activation byte is included (the window sends it on 4j).
      always_comb begin
        unused_bp_lo        = bp[7:0];
        bf_prod[S0][p]      = {bp[15:8], 8'd0};
        bf_prod[S0+1][p]    = bp[31:16];
        bf_prod[S0+2][p]    = '0;
        bf_prod[S0+3][p]    = '0;
        alt_poison[S0][p]   = wpoison_r[S0] | act_poison_r[S0][p] | act_poison_r[S0+1][p];
        alt_poison[S0+1][p] = alt_poison[S0][p];
        alt_poison[S0+2][p] = 1'b0;
        alt_poison[S0+3][p] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- FP8 MACs
  // The significand product comes from the multiplier of cell 2j, given the weight's
  // significand (its weight register) and the activation's (o_xsig of ri_mac_fp8); the
  // weight's sign and exponent code (register of slot 2j+1) are decoded once per slot.
  // The product's BF16 encoding is stored in the stage-2 register of cell 2j; its poison is
  // the cell's own (weight poison of slot 2j OR activation poison of cell 2j).
  for (genvar j = 0; j < NF; j++) begin : g_fp8
    localparam int unsigned F0 = PAIR * j;  // slot index of FP8 slot j
    logic [WE_W-1:0] w_exp;
    logic            w_sign;
    logic            w_zero;
    logic            w_inf;
    logic            w_nan;

    always_comb begin
      w_sign = wt_r[F0+1][INT8_W-1];
      w_exp  = wt_r[F0+1][WE_W-1:0];
      w_zero = (w_exp == W_ZERO);
      w_inf  = (w_exp == W_INF);
      w_nan  = (w_exp == W_NAN);
    end

    for (genvar p = 0; p < L; p++) begin : g_lane
      ri_mac_fp8 u_fp8 (
          .i_w_sign(w_sign),
          .i_w_exp (w_exp),
          .i_w_zero(w_zero),
          .i_w_inf (w_inf),
          .i_w_nan (w_nan),
          .i_x     (act_r[F0][p]),
          .i_x_e5m2(ae5_r),
          .o_xsig  (f8_xsig[F0][p]),
          .i_sig   (mul[F0][p][2*FP8_SIG-1:0]),
          .o_p     (f8_prod[F0][p])
      );

      always_comb begin
        f8_xsig[F0+1][p] = '0;
        f8_prod[F0+1][p] = '0;
      end
    end
  end

  // Stage-2 alternative inputs of the cells: cell 4j takes the BF16 low half or the product
  // of FP8 slot 2j by the mode of stage 1, cell 4j+1 the BF16 high half, cell 4j+2 the
  // product of FP8 slot 2j+1; cell 4j+3 takes none.
  always_comb begin
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < L; p++) begin
        case (s % QUAD)
          0: alt_prod[s][p] = fp8_v[1] ? f8_prod[s][p] : bf_prod[s][p];
          1: alt_prod[s][p] = bf_prod[s][p];
          2: alt_prod[s][p] = f8_prod[s][p];
          default: alt_prod[s][p] = '0;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  always_comb begin
    o_prod        = i8_prod;
    o_prod_poison = i8_poison;
    if (fp8_v[3]) begin
      for (int s = 0; s < S; s++) begin
        for (int p = 0; p < L; p++) begin
          o_prod[s][p]        = '0;
          o_prod_poison[s][p] = 1'b0;
          if (s % PAIR == 0 && slot_v[3][s]) begin
            o_prod[s][p]        = {out_r[s][p], HALF_W'(0)};
            o_prod_poison[s][p] = out_poison_r[s][p];
          end
        end
      end
    end
    if (bf16_v[3]) begin
      for (int s = 0; s < S; s++) begin
        for (int p = 0; p < L; p++) begin
          o_prod[s][p]        = '0;
          o_prod_poison[s][p] = 1'b0;
          if (s % QUAD == 0 && slot_v[3][s]) begin
            o_prod[s][p]        = {out_r[s+1][p], out_r[s][p]};
            o_prod_poison[s][p] = out_poison_r[s][p];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // Products leave exactly MAC_LAT cycles after their operands, in order.
  a_valid_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##3 o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##3 !o_valid);
  // Slot valid bits are only meaningful with i_valid.
  a_slot_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slot_valid != '0) |-> i_valid);
  // The datapath clock runs whenever a stage register has to load.
  a_gate_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cell_ld[0] | cell_ld[1] | cell_ld[2])
      != '0 |-> gclk_en);
  // In a BF16 group the significand product of cell 4j is at least 2^14 (both hidden
  // bits set) and the weight of slot 4j+1 is zero.
  for (genvar j = 0; j < NB; j++) begin : g_chk_bf16
    for (genvar p = 0; p < L; p++) begin : g_lane
      a_sig_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bf16_v[1] && slot_v[1][QUAD*j] |-> mul[QUAD*j][p][15:14] != 2'b00);
    end
    a_bf16_zero_wt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bf16_v[1] && slot_v[1][QUAD*j] |-> wt_r[QUAD*j+1] == '0 && !wpoison_r[QUAD*j+1]);
  end
  // FP8 groups come with DT_INT8; a finite non-zero FP8 product has both hidden bits (its
  // significand product is at least 64) and an exponent inside the FP8 product range.
  a_fp8_dtype :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_fp8) |-> (i_dtype == DT_INT8));
  for (genvar j = 0; j < NF; j++) begin : g_chk_fp8
    for (genvar p = 0; p < L; p++) begin : g_lane
      a_fp8_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fp8_v[1] && slot_v[1][PAIR*j] && f8_prod[PAIR*j][p][14:7] != '1
         && f8_prod[PAIR*j][p][14:7] != '0) |->
        (mul[PAIR*j][p][7:6] != 2'b00 && f8_prod[PAIR*j][p][14:7] >= 8'd95
         && f8_prod[PAIR*j][p][14:7] <= 8'd158));
    end
  end
  // BF16 groups use slot indices 4j only, FP8 groups slot indices 2j only.
  for (genvar s = 0; s < S; s++) begin : g_chk_slot
    if (s % PAIR != 0) begin : g_fp8_idx
      a_fp8_index :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_fp8) |-> !i_slot_valid[s]);
    end
    if (s % QUAD != 0) begin : g_bf16_idx
      a_bf16_index :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_dtype == DT_BF16) |-> !i_slot_valid[s]);
    end
    // An empty slot gives a zero, unpoisoned product in every lane.
    a_empty_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !slot_v[STAGES][s] |-> (o_prod[s] == '0) && (o_prod_poison[s] == '0));
  end
`endif

endmodule
