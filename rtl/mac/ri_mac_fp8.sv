// ri_mac_fp8: activation decode, exponent, special cases and result of one FP8 MAC in one
// lane: fmul8 of the numerics chapter (FP8) around a significand product made by the
// multiplier of the MAC's first cell. The weight arrives decoded once per slot (sign,
// exponent code, zero, infinity, NaN; significand in the cell's weight register). The
// activation byte (E4M3 or E5M2 by i_x_e5m2) is decoded here: a subnormal is normalized
// (its leading one becomes the hidden bit), so o_xsig = {1, f[2:0]} for every non-zero
// finite value and the product of the two 4-bit significands, i_sig, lies in [64, 225].
// Every FP8 product is exact with at most eight significant bits and a magnitude in
// [2^-32, 57344^2], so it is a normal BF16 value: the result o_p is its BF16 encoding
// (the binary32 product is {o_p, 16'b0}); nothing rounds, overflows or underflows. NaN in,
// or zero times infinity, gives 0x7FC0; infinity times a non-zero value is infinity of the
// product's sign; a zero product has the sign s_w ^ s_x.
// Combinational (between the MAC array's stages 1 and 2); no clock, no handshake.
module ri_mac_fp8 #(
    localparam int unsigned SIG_W = 4,  // significand with its hidden bit
    localparam int unsigned XE_W  = 5,  // activation exponent + 16
    localparam int unsigned WE_W  = 7,  // weight exponent + 111
    localparam int unsigned BF_W  = 16  // BF16 encoding of the product
) (
    input  logic               i_w_sign,  // weight sign
    input  logic [   WE_W-1:0] i_w_exp,   // weight exponent + 111 (95..126 when finite)
    input  logic               i_w_zero,  // weight zero
    input  logic               i_w_inf,   // weight infinity (E5M2)
    input  logic               i_w_nan,   // weight NaN
    input  logic [        7:0] i_x,       // activation byte
    input  logic               i_x_e5m2,  // activation format: 0 E4M3, 1 E5M2
    output logic [  SIG_W-1:0] o_xsig,    // activation significand to the multiplier
    input  logic [2*SIG_W-1:0] i_sig,     // significand product, value in [64, 225]
    output logic [   BF_W-1:0] o_p        // BF16 encoding of the product
);

  localparam int unsigned EXP_W = 8;  // BF16 and binary32 exponent
  localparam int unsigned FRAC_W = 7;  // BF16 fraction
  localparam logic [BF_W-1:0] QNAN = 16'h7FC0;
  // Activation exponent codes ex + 16 of the subnormals, from the largest: E4M3 2^-7,
  // 2^-8, 2^-9; E5M2 2^-15, 2^-16. Normal values: E4M3 e + 9, E5M2 e + 1.
  localparam logic [XE_W-1:0] E4_SUB0 = 5'd9;
  localparam logic [XE_W-1:0] E4_SUB1 = 5'd8;
  localparam logic [XE_W-1:0] E4_SUB2 = 5'd7;
  localparam logic [XE_W-1:0] E4_NORM_OFS = 5'd9;
  localparam logic [XE_W-1:0] E5_SUB0 = 5'd1;
  localparam logic [XE_W-1:0] E5_SUB1 = 5'd0;
  localparam logic [XE_W-1:0] E5_NORM_OFS = 5'd1;

  logic            x_zero;
  logic            x_inf;
  logic            x_nan;
  logic [XE_W-1:0] x_exp;
  logic [     2:0] x_frac;

  // ------------------------------------------------------------ activation decode
  always_comb begin : p_dec
    logic [3:0] e4;
    logic [2:0] m4;
    logic [4:0] e5;
    logic [1:0] m5;
    e4     = i_x[6:3];
    m4     = i_x[2:0];
    e5     = i_x[6:2];
    m5     = i_x[1:0];
    x_zero = (i_x[6:0] == '0);
    x_exp  = '0;
    x_frac = '0;
    if (!i_x_e5m2) begin
      x_inf = 1'b0;
      x_nan = (i_x[6:0] == '1);
      if (e4 != '0) begin
        x_exp  = XE_W'(e4) + E4_NORM_OFS;
        x_frac = m4;
      end else if (m4[2]) begin
        x_exp  = E4_SUB0;
        x_frac = {m4[1:0], 1'b0};
      end else if (m4[1]) begin
        x_exp  = E4_SUB1;
        x_frac = {m4[0], 2'b00};
      end else begin
        x_exp = E4_SUB2;
      end
    end else begin
      x_inf = (e5 == '1) && (m5 == '0);
      x_nan = (e5 == '1) && (m5 != '0);
      if (e5 != '0) begin
        x_exp  = e5 + E5_NORM_OFS;
        x_frac = {m5, 1'b0};
      end else if (m5[1]) begin
        x_exp  = E5_SUB0;
        x_frac = {m5[0], 2'b00};
      end else begin
        x_exp = E5_SUB1;
      end
    end
    o_xsig = {!x_zero, x_frac};
  end

  // ------------------------------------------------------------ product
  // The product of two significands {1, f} / 8 lies in [1, 4): one bit of normalization.
  // Biased exponent 127 + ew + ex + norm = (ew + 111) + (ex + 16) + norm, 95..158.
  always_comb begin : p_res
    logic              norm;
    logic [ EXP_W-1:0] pexp;
    logic [FRAC_W-1:0] frac;
    logic              sign;
    logic              res_nan;
    logic              res_inf;
    logic              res_zero;
    norm     = i_sig[2*SIG_W-1];
    pexp     = EXP_W'(i_w_exp) + EXP_W'(x_exp) + EXP_W'(norm);
    frac     = norm ? i_sig[FRAC_W-1:0] : {i_sig[FRAC_W-2:0], 1'b0};
    sign     = i_w_sign ^ i_x[7];
    res_nan  = i_w_nan || x_nan || (i_w_inf && x_zero) || (x_inf && i_w_zero);
    res_inf  = (i_w_inf || x_inf) && !res_nan;
    res_zero = (i_w_zero || x_zero) && !res_nan && !res_inf;
    if (res_nan) begin
      o_p = QNAN;
    end else if (res_inf) begin
      o_p = {sign, {EXP_W{1'b1}}, FRAC_W'(0)};
    end else if (res_zero) begin
      o_p = {sign, (BF_W - 1)'(0)};
    end else begin
      o_p = {sign, pexp, frac};
    end
  end

endmodule
