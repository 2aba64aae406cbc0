// ri_bf16_mul: bmul of the numerics chapter (Binary32 operations): the product of two BF16
// values as binary32. Subnormal inputs are read as zero of their sign; the 8 x 8-bit
// significand product is exact and fits the binary32 significand, so the only rounding is
// to the exponent range: a magnitude of at least 2^128 gives infinity, below 2^-126 zero of
// the product's sign. NaN in, or zero times infinity, gives the canonical quiet NaN
// 0x7FC00000; infinity times a non-zero value is infinity of the product's sign.
// Front half: operand decode, significand multiply, exponent sum. Back half: one-bit
// normalization, range check, special results.
// STAGES = 0: combinational (i_clk, i_en unused). STAGES = 1: output register. STAGES = 2:
// a register between the halves and an output register. Every register loads when i_en
// is high (i_en advances the whole pipeline), so o_p shows the product of the inputs of
// the STAGES-th last enabled cycle. Datapath only: no reset, no handshake.
module ri_bf16_mul #(
    parameter int unsigned STAGES = 1
) (
    input  logic        i_clk,  // clock (registered variants)
    input  logic        i_en,   // advance the pipeline
    input  logic [15:0] i_w,    // BF16 operand (weight)
    input  logic [15:0] i_x,    // BF16 operand (activation)
    output logic [31:0] o_p     // binary32 product
);

  localparam int unsigned EXP_W = 8;  // BF16 and binary32 exponent
  localparam int unsigned MAN_W = 7;  // BF16 fraction
  localparam int unsigned SIG_W = MAN_W + 1;  // significand with hidden bit
  localparam int unsigned PRD_W = 2 * SIG_W;  // exact significand product
  localparam int unsigned FRAC_W = 23;  // binary32 fraction
  localparam int unsigned ESUM_W = EXP_W + 2;  // signed biased exponent sum
  localparam logic [EXP_W-1:0] EXP_MAX = '1;  // infinity / NaN exponent
  localparam logic signed [ESUM_W-1:0] BIAS = ESUM_W'(127);
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // Front-half result, the register between the halves for STAGES = 2.
  typedef struct packed {
    logic                     sign;      // sign of the product
    logic                     res_nan;   // NaN result
    logic                     res_inf;   // infinity result
    logic                     res_zero;  // zero result (an operand zero or subnormal)
    logic signed [ESUM_W-1:0] esum;      // ew + ex - bias
    logic [PRD_W-1:0]         sig_prd;   // significand product, value in [1, 4)
  } front_t;

  front_t        fr;
  front_t        bk_in;
  logic   [31:0] prod;

  // ------------------------------------------------------------ front half
  always_comb begin
    logic [EXP_W-1:0] ew;
    logic [EXP_W-1:0] ex;
    logic             w_zero;
    logic             x_zero;
    logic             w_inf;
    logic             x_inf;
    logic             w_nan;
    logic             x_nan;
    ew          = i_w[14:7];
    ex          = i_x[14:7];
    // A zero exponent is zero or subnormal: both read as zero.
    w_zero      = (ew == '0);
    x_zero      = (ex == '0);
    w_inf       = (ew == EXP_MAX) && (i_w[MAN_W-1:0] == '0);
    x_inf       = (ex == EXP_MAX) && (i_x[MAN_W-1:0] == '0);
    w_nan       = (ew == EXP_MAX) && (i_w[MAN_W-1:0] != '0);
    x_nan       = (ex == EXP_MAX) && (i_x[MAN_W-1:0] != '0);
    fr.sign     = i_w[15] ^ i_x[15];
    fr.res_nan  = w_nan || x_nan || (w_inf && x_zero) || (x_inf && w_zero);
    fr.res_inf  = w_inf || x_inf;
    fr.res_zero = w_zero || x_zero;
    fr.esum     = $signed({2'b00, ew}) + $signed({2'b00, ex}) - BIAS;
    fr.sig_prd  = {1'b1, i_w[MAN_W-1:0]} * {1'b1, i_x[MAN_W-1:0]};
  end

  // ------------------------------------------------------------ back half
  always_comb begin
    logic signed [ESUM_W-1:0] e_res;
    logic        [FRAC_W-1:0] frac;
    // The product is in [1, 4): one bit of normalization, no rounding.
    if (bk_in.sig_prd[PRD_W-1]) begin
      e_res = bk_in.esum + ESUM_W'(1);
      frac  = {bk_in.sig_prd[PRD_W-2:0], (FRAC_W - PRD_W + 1)'(0)};
    end else begin
      e_res = bk_in.esum;
      frac  = {bk_in.sig_prd[PRD_W-3:0], (FRAC_W - PRD_W + 2)'(0)};
    end
    if (bk_in.res_nan) begin
      prod = QNAN;
    end else if (bk_in.res_inf) begin
      prod = {bk_in.sign, EXP_MAX, FRAC_W'(0)};
    end else if (bk_in.res_zero || e_res <= $signed(ESUM_W'(0))) begin
      // Zero operand, or a magnitude below 2^-126: zero of the product's sign.
      prod = {bk_in.sign, 31'd0};
    end else if (e_res >= $signed({2'b00, EXP_MAX})) begin
      // Magnitude at least 2^128.
      prod = {bk_in.sign, EXP_MAX, FRAC_W'(0)};
    end else begin
      prod = {bk_in.sign, e_res[EXP_W-1:0], frac};
    end
  end

  // ------------------------------------------------------------ pipeline registers
  if (STAGES == 0) begin : g_comb
    assign bk_in = fr;
    assign o_p   = prod;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clk;
    assign unused_clk = i_clk ^ i_en;
    /* verilator lint_on UNUSEDSIGNAL */
  end else if (STAGES == 1) begin : g_one
    logic [31:0] p_r;
    assign bk_in = fr;
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        p_r <= prod;
      end
    end
    assign o_p = p_r;
  end else begin : g_two
    front_t        fr_r;
    logic   [31:0] p_r;
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        fr_r <= fr;
        p_r  <= prod;
      end
    end
    assign bk_in = fr_r;
    assign o_p   = p_r;
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES > 2) begin : g_stages_check
    $error("ri_bf16_mul: STAGES must be 0, 1 or 2");
  end

`ifndef SYNTHESIS
  // A NaN result is always the canonical quiet NaN.
  always_comb begin
    if (!$isunknown(prod)) begin
      a_nan_canonical :
      assert (prod[30:23] != EXP_MAX || prod[22:0] == '0 || prod == QNAN)
      else $error("ri_bf16_mul: non-canonical NaN");
    end
  end
`endif

endmodule
