// ri_mac_bf16: exponent, special cases and binary32 assembly of one BF16 MAC in one lane:
// bmul of the numerics chapter (Binary32 operations) around a significand product made
// by the first cell's multiplier. Inputs: the weight's decode, shared by the lanes of the
// slot (sign, exponent + 1, zero, infinity, NaN), the activation's two stage-1 bytes and
// the exact 16-bit significand product {1, wf} x {1, xf}. Subnormal operands are read
// as zero of their sign; the product is exact, so the only rounding is to the exponent
// range: a magnitude of at least 2^128 gives infinity, below 2^-126 zero of the product's
// sign. NaN in, or zero times infinity, gives the canonical quiet NaN 0x7FC00000;
// infinity times a non-zero value is infinity of the product's sign. Bits [7:0] of the
// result are always zero (an 8 x 8-bit product fills 16 of the 24 significand bits).
// Combinational (between the MAC array's stages 1 and 2); no clock, no handshake.
module ri_mac_bf16 #(
    localparam int unsigned EXP_W = 8,  // BF16 and binary32 exponent
    localparam int unsigned SIG_W = 16  // exact significand product
) (
    input  logic             i_w_sign,  // weight sign
    input  logic [  EXP_W:0] i_w_exp1,  // weight exponent + 1 (1..256)
    input  logic             i_w_zero,  // weight zero or subnormal
    input  logic             i_w_inf,   // weight infinity
    input  logic             i_w_nan,   // weight NaN
    input  logic [      7:0] i_x_hi,    // activation bits [15:8]
    input  logic [      7:0] i_x_lo,    // activation bits [7:0]
    input  logic [SIG_W-1:0] i_sig,     // significand product, value in [2^14, 2^16)
    output logic [     31:0] o_p        // binary32 product
);

  localparam int unsigned MAN_W = 7;  // BF16 fraction
  localparam int unsigned FRAC_W = 23;  // binary32 fraction
  localparam int unsigned U_W = EXP_W + 2;  // biased result exponent + 128, no overflow
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  logic [ EXP_W-1:0] ex;
  logic              x_zero;
  logic              x_inf;
  logic              x_nan;
  logic              sign;
  logic              norm;
  logic [   U_W-1:0] u;
  logic [FRAC_W-1:0] frac;

  // Activation decode. A zero exponent is zero or subnormal: both read as zero.
  always_comb begin
    logic x_max;
    logic x_fz;
    ex     = {i_x_hi[MAN_W-1:0], i_x_lo[MAN_W]};
    x_max  = (ex == EXP_MAX);
    x_fz   = (i_x_lo[MAN_W-1:0] == '0);
    x_zero = (ex == '0);
    x_inf  = x_max && x_fz;
    x_nan  = x_max && !x_fz;
    sign   = i_w_sign ^ i_x_hi[MAN_W];
  end

  // The product is in [1, 4): one bit of normalization, no rounding. The result exponent
  // is ew + ex - 127 + norm = u - 128 with u = (ew + 1) + ex + norm, so the range checks
  // compare u with constants and the exponent field is u[7:0] with bit 7 inverted.
  always_comb begin
    norm = i_sig[SIG_W-1];
    u    = U_W'(i_w_exp1) + U_W'(ex) + U_W'(norm);
    if (norm) begin
      frac = {i_sig[SIG_W-2:0], (FRAC_W - SIG_W + 1)'(0)};
    end else begin
      frac = {i_sig[SIG_W-3:0], (FRAC_W - SIG_W + 2)'(0)};
    end
  end

  // Result select as AND-OR terms rather than a priority chain (fewer cells after the
  // flow's mapping): NaN, then infinity (an infinite operand, or u >= 383: at least
  // 2^128), then zero (a zero operand, or u <= 128: below 2^-126), else the normal
  // product. u <= 128 and u >= 383 are compared bit by bit (128 = 0_1000_0000,
  // 383 = 1_0111_1111) instead of by comparison operators.
  always_comb begin
    logic res_nan;
    logic res_inf;
    logic res_zero;
    logic unf;
    logic ovf;
    logic normal;
    logic big;
    res_nan    = i_w_nan || x_nan || (i_w_inf && x_zero) || (x_inf && i_w_zero);
    res_inf    = i_w_inf || x_inf;
    res_zero   = i_w_zero || x_zero;
    unf        = !u[EXP_W+1] && !u[EXP_W] && (!u[EXP_W-1] || (u[EXP_W-2:0] == '0));
    ovf        = u[EXP_W+1] || (u[EXP_W] && (u[EXP_W-1] || (u[EXP_W-2:0] == '1)));
    normal     = !res_nan && !res_inf && !res_zero && !unf && !ovf;
    big        = !res_nan && (res_inf || (!res_zero && ovf));
    o_p[31]    = sign && !res_nan;
    o_p[30:23] = ({EXP_W{normal}} & {~u[EXP_W-1], u[EXP_W-2:0]}) | {EXP_W{big || res_nan}};
    o_p[22]    = (normal && frac[FRAC_W-1]) || res_nan;
    o_p[21:0]  = {(FRAC_W - 1) {normal}} & frac[FRAC_W-2:0];
  end

`ifndef SYNTHESIS
  // A NaN result is always the canonical quiet NaN.
  always_comb begin
    if (!$isunknown(o_p)) begin
      a_nan_canonical :
      assert (o_p[30:23] != EXP_MAX || o_p[22:0] == '0 || o_p == QNAN)
      else $error("ri_mac_bf16: non-canonical NaN");
    end
  end
`endif

endmodule
