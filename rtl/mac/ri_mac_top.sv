// ri_mac_top: NUM_SLOTS x NUM_LANES multiply array in MAC_LAT (3) pipeline stages.
// INT8 (i_dtype = DT_INT8): one signed 8x8 product per cell, sign-extended into the 32-bit
// product field. BF16 (DT_BF16): one BF16 MAC per four cells; BF16 slot j is slot index
// 4j, its weight in i_wt[4j], its activation in i_act[4j] (low byte) and i_act[4j+1] (high
// byte), its binary32 product (bmul) in o_prod[4j] with o_prod_poison[4j]; the other
// three indices of the slot give zero. The significand product is made by the multiplier
// of cell 4j (9 x 9 signed, serving INT8 and the significands), exponent and special
// cases by ri_mac_bf16. Stage 1 registers the operands (one weight register per slot,
// one activation register per cell), stage 2 the products (a BF16 product in the stage-2
// registers of cells 4j and 4j+1), stage 3 the outputs. Inputs of cycle t appear at the
// outputs in cycle t + MAC_LAT; no handshake, no stall. Empty slots are operand-gated (no
// register of the slot is loaded) and give a zero, unpoisoned product. A product is
// poisoned when its weight or its activation is. The datapath registers run on a clock
// gated off (ri_clk_gate) while no operand is in flight.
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

  // ---------------------------------------------------------------- parameter checks
  if (MAC_LAT != STAGES) begin : g_bad_lat
    $error("ri_mac_top: MAC_LAT must equal the three pipeline stages of the array");
  end
  if (S < QUAD || L < 1 || S % QUAD != 0) begin : g_bad_size
    $error("ri_mac_top: NUM_SLOTS must be a multiple of 4, NUM_LANES at least 1");
  end

  // ---------------------------------------------------------------- valid pipeline
  // Index k of the per-stage vectors describes the operands entering stage k + 1
  // (k = 0: the inputs). valid_r, bf16_r and slot_v_r run on the free clock (reset).
  logic [STAGES-1:0]        valid_r;
  logic [STAGES-1:0]        bf16_r;
  logic [STAGES-1:0][S-1:0] slot_v_r;
  logic [  STAGES:0][S-1:0] slot_v;  // INT8 meaning: slot index valid
  logic [  STAGES:0]        bf16_v;  // the stage holds a BF16 group
  logic [STAGES-1:0][S-1:0] cell_ld;  // cell registers of the stage load
  logic                     gclk_en;
  logic                     gclk;

  always_comb begin
    slot_v[0] = i_valid ? i_slot_valid : '0;
    bf16_v[0] = i_valid && (i_dtype == DT_BF16);
    for (int k = 1; k <= STAGES; k++) begin
      slot_v[k] = slot_v_r[k-1];
      bf16_v[k] = bf16_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      bf16_r   <= '0;
      slot_v_r <= '0;
    end else begin
      valid_r  <= {valid_r[STAGES-2:0], i_valid};
      bf16_r   <= {bf16_r[STAGES-2:0], bf16_v[0]};
      slot_v_r <= {slot_v_r[STAGES-2:0], slot_v[0]};
    end
  end

  always_comb begin
    o_valid = valid_r[STAGES-1];
  end

  // A cell loads for its own valid slot; in BF16 mode cell 4j+1 also loads for slot 4j
  // (high activation byte, high product half). Cells 4j+2 and 4j+3 stay idle in BF16.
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
  logic [S-1:0][INT8_W-1:0]             wt_r;  // stage-1 weight, low byte
  logic [S-1:0]                         wpoison_r;
  logic [S-1:0]                         wt_ld;  // stage-1 weight register loads
  logic [S-1:0][INT8_W-1:0]             wt_in;
  logic [S-1:0][     L-1:0][INT8_W-1:0] act_r;  // stage-1 activations (from the cells)
  logic [S-1:0][     L-1:0]             act_poison_r;
  logic [S-1:0][     L-1:0][      15:0] mul;  // stage-2 inputs of the cells' multipliers
  logic [S-1:0][     L-1:0][      15:0] out_r;  // stage-3 registers (from the cells)
  logic [S-1:0][     L-1:0]             out_poison_r;
  logic [S-1:0][     L-1:0][      15:0] alt_prod;  // BF16 product halves to the cells
  logic [S-1:0][     L-1:0]             alt_poison;
  logic [S-1:0][     L-1:0][      31:0] i8_prod;  // INT8 products of the cells
  logic [S-1:0][     L-1:0]             i8_poison;

  // Stage-1 weight registers, one per slot, shared by its NUM_LANES cells. In a BF16 group
  // slot 4j+1 loads a zero weight: its cells hold the high activation bytes, and a zero
  // weight keeps their INT8 multipliers from toggling (one AND per weight bit and slot
  // instead of operand isolation in every lane).
  always_comb begin
    for (int s = 0; s < S; s++) begin
      wt_ld[s] = slot_v[0][s];
      wt_in[s] = i_wt[s][INT8_W-1:0];
      if (s % QUAD == 1 && bf16_v[0]) begin
        wt_ld[s] = slot_v[0][s-1];
        wt_in[s] = '0;
      end
    end
  end

  for (genvar s = 0; s < S; s++) begin : g_slot
    localparam bit SIG = (s % QUAD == 0);  // this slot's cells make BF16 significands

    always_ff @(posedge gclk) begin
      if (wt_ld[s]) begin
        wt_r[s]      <= wt_in[s];
        wpoison_r[s] <= i_wpoison[s] && !(s % QUAD == 1 && bf16_v[0]);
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
          .i_out_valid   (slot_v[3][s] && !bf16_v[3]),
          .i_sig         (bf16_v[1]),
          .i_alt_sel     (bf16_v[1] && (s % QUAD < 2)),
          .i_act         (i_act[s][p]),
          .i_act_poison  (i_act_poison[s][p]),
          .i_wt_r        (wt_r[s]),
          .i_wpoison_r   (wpoison_r[s]),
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
        alt_prod[S0][p]     = {bp[15:8], 8'd0};
        alt_prod[S0+1][p]   = bp[31:16];
        alt_prod[S0+2][p]   = '0;
        alt_prod[S0+3][p]   = '0;
        alt_poison[S0][p]   = wpoison_r[S0] | act_poison_r[S0][p] | act_poison_r[S0+1][p];
        alt_poison[S0+1][p] = alt_poison[S0][p];
        alt_poison[S0+2][p] = 1'b0;
        alt_poison[S0+3][p] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  always_comb begin
    o_prod        = i8_prod;
    o_prod_poison = i8_poison;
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
  // BF16 groups use slot indices 4j only.
  for (genvar s = 0; s < S; s++) begin : g_chk_slot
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
