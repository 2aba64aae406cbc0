// ri_mac_cell: one cell of the MAC array (one weight slot x one pixel lane).
// INT8: signed 8 x 8 multiply. The slot's stage-1 weight register is shared by the
// lanes of the slot and passed in; the cell holds the stage-1 activation register, the
// stage-2 product register and the stage-3 output register, each loaded only when its
// slot carries a valid operand (operand gating: an empty slot toggles no register).
// SIG = 1 (the first cell of each BF16 MAC): the multiplier is 9 x 9 signed, so with
// i_sig it multiplies the unsigned 8-bit BF16 significands {1, bits [6:0]} of the weight
// and activation bytes (product below 2^16, on o_mul) with the cells that serve INT8.
// FP8 (i_fp8, the first cell of each FP8 MAC): the activation operand of the multiplier
// is the decoded 4-bit significand i_xsig (the weight register already holds the weight's),
// so the cell's multiplier makes the unsigned FP8 significand product.
// BF16 and FP8: with i_alt_sel the stage-2 register takes i_alt_prod (a product or one
// half of it, assembled in ri_mac_top) instead of the own product; with i_alt_psel its
// poison takes i_alt_poison instead of the own (weight or activation) poison.
// Latency: operands presented with i_ld_op appear on o_prod three clocks later, while
// i_out_valid (the INT8 slot valid bit of stage 3) is high; otherwise o_prod is zero.
// No handshake, no stall, no reset (datapath only; the valid bits live in ri_mac_top).
module ri_mac_cell #(
    parameter bit SIG = 1'b0,  // the multiplier also takes BF16 significands
    localparam int unsigned INT8_W = 8,  // INT8 operand width
    localparam int unsigned MUL_W = 16,  // product width (signed INT8, unsigned significand)
    localparam int unsigned PROD_W = 32,  // product field width towards the accumulator
    localparam int unsigned FP8_SIG = 4  // FP8 significand with its hidden bit
) (
    input  logic               i_clk,           // clock (gated by ri_mac_top)
    // stage enables from the slot valid pipeline
    input  logic               i_ld_op,         // stage 1: load the activation operand
    input  logic               i_ld_prod,       // stage 2: load the product
    input  logic               i_ld_out,        // stage 3: load the output register
    input  logic               i_out_valid,     // stage-3 INT8 slot valid
    input  logic               i_sig,           // stage 1 holds BF16 operands (SIG cells)
    input  logic               i_fp8,           // stage 1 holds FP8 operands (FP8 cells)
    input  logic               i_alt_sel,       // stage 2 loads i_alt_prod (BF16, FP8)
    input  logic               i_alt_psel,      // stage-2 poison from i_alt_poison (BF16)
    // operands
    input  logic [ INT8_W-1:0] i_act,           // activation byte (stage-1 input)
    input  logic               i_act_poison,    // activation poison (stage-1 input)
    input  logic [ INT8_W-1:0] i_wt_r,          // registered stage-1 weight of the slot
    input  logic               i_wpoison_r,     // registered stage-1 weight poison
    input  logic [FP8_SIG-1:0] i_xsig,          // FP8 activation significand (stage 1)
    // BF16 product half and poison (stage-2 input)
    input  logic [  MUL_W-1:0] i_alt_prod,
    input  logic               i_alt_poison,
    // registered operands, the product and the output towards the BF16 MAC
    output logic [ INT8_W-1:0] o_act_r,         // stage-1 activation register
    output logic               o_act_poison_r,  // stage-1 activation poison
    output logic [  MUL_W-1:0] o_mul,           // product of the stage-1 operands
    output logic [  MUL_W-1:0] o_out_r,         // stage-3 output register
    output logic               o_out_poison_r,  // stage-3 output poison
    // INT8 product
    output logic [ PROD_W-1:0] o_prod,
    output logic               o_poison
);

  localparam int unsigned FRAC_W = 7;  // BF16 fraction bits in the low byte
  localparam int unsigned OPD_W = INT8_W + 1;  // 9-bit signed operands of a SIG cell

  logic [INT8_W-1:0] act_r;
  logic              act_poison_r;
  logic [ MUL_W-1:0] mul_nxt;
  logic [ MUL_W-1:0] mul_r;
  logic              mul_poison_r;
  logic [ MUL_W-1:0] out_r;
  logic              out_poison_r;

  // Stage 1: activation operand register.
  always_ff @(posedge i_clk) begin
    if (i_ld_op) begin
      act_r        <= i_act;
      act_poison_r <= i_act_poison;
    end
  end

  // Stage 2: the multiply is the only logic between stage 1 and stage 2 (with the
  // operand selection of a SIG cell, two gates per operand).
  if (SIG) begin : g_sig
    logic signed [OPD_W-1:0] mul_a;
    logic signed [OPD_W-1:0] mul_b;
    logic signed [MUL_W-1:0] mul_p;
    // INT8: sign-extended bytes. BF16: {0, 1, fraction}, the hidden bit in place of the
    // exponent's low bit, so the product is the exact unsigned significand product. Both
    // products fit the low 16 bits of the 18-bit product, so the multiply is made at 16
    // bits (the same partial-product array as the INT8 cells' 8 x 8 multiply).
    // FP8: the weight register holds {0, significand}, the activation operand is the
    // decoded significand, both non-negative.
    always_comb begin
      mul_a = i_sig ? {2'b01, i_wt_r[FRAC_W-1:0]} : {i_wt_r[INT8_W-1], i_wt_r};
      if (i_sig) begin
        mul_b = {2'b01, act_r[FRAC_W-1:0]};
      end else if (i_fp8) begin
        mul_b = OPD_W'(i_xsig);
      end else begin
        mul_b = {act_r[INT8_W-1], act_r};
      end
      mul_p   = mul_a * mul_b;
      mul_nxt = mul_p;
    end
  end else begin : g_int8
    logic signed [ MUL_W-1:0] mul_p;
    logic signed [INT8_W-1:0] mul_b;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                     unused_sig;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_sig = i_sig;
    always_comb begin
      mul_b   = i_fp8 ? INT8_W'(i_xsig) : act_r;
      mul_p   = $signed(i_wt_r) * mul_b;
      mul_nxt = mul_p;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ld_prod) begin
      mul_r        <= i_alt_sel ? i_alt_prod : mul_nxt;
      mul_poison_r <= i_alt_psel ? i_alt_poison : (i_wpoison_r | act_poison_r);
    end
  end

  // Stage 3: output register, so the reduction network starts from a register.
  always_ff @(posedge i_clk) begin
    if (i_ld_out) begin
      out_r        <= mul_r;
      out_poison_r <= mul_poison_r;
    end
  end

  // Empty slots give a zero, unpoisoned product; the register itself is not touched.
  always_comb begin
    o_prod   = i_out_valid ? {{(PROD_W - MUL_W) {out_r[MUL_W-1]}}, out_r} : '0;
    o_poison = i_out_valid & out_poison_r;
  end

  assign o_act_r        = act_r;
  assign o_act_poison_r = act_poison_r;
  assign o_mul          = mul_nxt;
  assign o_out_r        = out_r;
  assign o_out_poison_r = out_poison_r;

endmodule
