// ri_fp32_mul_rnd: the last step of the binary32 multiplication fmul(a, b) of the numerics
// chapter, shared by every binary32 multiplier (ri_fp32_mul, the post-processor's lane
// multiplier): from the exact 48-bit significand product of two normal operands (in
// [2^46, 2^48)) and the biased exponent sum, it normalizes, rounds to 24 significant bits
// with round to nearest even, and applies the exponent range: overflow gives infinity of
// the product's sign, a magnitude below 2^-126 after rounding becomes zero of its sign. A
// special result (NaN, infinity or zero operand), decided by the caller, passes unchanged.
// Latency: combinational; the caller registers the result.
module ri_fp32_mul_rnd #(
    localparam int unsigned EXP_W  = 8,
    localparam int unsigned SIG_W  = 24,
    localparam int unsigned PROD_W = 2 * SIG_W,
    localparam int unsigned EXS_W  = EXP_W + 2   // signed exponent sum
) (
    input  logic [PROD_W-1:0] i_prod,      // exact significand product
    input  logic [ EXS_W-1:0] i_exs,       // ea + eb - bias, signed
    input  logic              i_sign,      // sign of the product
    input  logic              i_spec,      // a special result: i_spec_val
    input  logic [      31:0] i_spec_val,
    output logic [      31:0] o_res        // fmul(a, b)
);

  localparam int unsigned FRAC_W = SIG_W - 1;
  localparam int unsigned EXP_MAX = (1 << EXP_W) - 1;  // infinity and NaN exponent

  logic [SIG_W-1:0] mant;  // the product's 24 leading bits
  logic             guard;
  logic             sticky;
  logic             inc;  // round up (nearest, ties to even)
  logic [  SIG_W:0] mant_r;  // rounded significand
  logic [EXS_W-1:0] exn;  // exponent after normalization
  logic [EXS_W-1:0] exr;  // exponent after rounding

  // Normalize: a product in [2, 4) moves one bit right.
  always_comb begin
    if (i_prod[PROD_W-1]) begin
      mant   = i_prod[PROD_W-1-:SIG_W];
      guard  = i_prod[SIG_W-1];
      sticky = |i_prod[SIG_W-2:0];
      exn    = i_exs + EXS_W'(1);
    end else begin
      mant   = i_prod[PROD_W-2-:SIG_W];
      guard  = i_prod[SIG_W-2];
      sticky = |i_prod[SIG_W-3:0];
      exn    = i_exs;
    end
  end

  // Round; a carry out of the significand (rounded up to the next power of two) leaves a
  // zero fraction and raises the exponent.
  assign inc    = guard && (sticky || mant[0]);
  assign mant_r = {1'b0, mant} + (SIG_W + 1)'(inc);
  assign exr    = mant_r[SIG_W] ? exn + EXS_W'(1) : exn;

  // Exponent range.
  always_comb begin
    if (i_spec) begin
      o_res = i_spec_val;
    end else if ($signed(exr) >= $signed(EXS_W'(EXP_MAX))) begin
      o_res = {i_sign, EXP_W'(EXP_MAX), FRAC_W'(0)};
    end else if ($signed(exr) <= $signed(EXS_W'(0))) begin
      o_res = {i_sign, 31'h0};  // below 2^-126 after rounding: flushed
    end else begin
      o_res = {i_sign, exr[EXP_W-1:0], mant_r[FRAC_W-1:0]};
    end
  end

endmodule
