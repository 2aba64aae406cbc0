// ri_fp32_mul: binary32 multiplication fmul(a, b) as the numerics chapter defines it:
// round to nearest even; a subnormal input is read as zero of its sign; a result whose
// magnitude after rounding to 24 significant bits (unbounded exponent) is below 2^-126
// becomes zero of its sign; NaN in, or zero times infinity, gives the canonical NaN
// 0x7FC00000; overflow gives infinity of the product's sign.
// Three parts: unpack and two 24 x 12 partial products of the significands; their sum
// (the exact 48-bit product) and the biased exponent sum; normalize (product in [1, 4)),
// RNE rounding and the exponent range (common cell ri_fp32_mul_rnd).
// Latency: STAGES (1..3) cycles of i_en. STAGES = 1 registers after the rounding only;
// 2 after the product sum and the rounding; 3 after each part. i_en advances every
// register of the pipeline together. No reset: a datapath cell; the caller tracks
// validity.
module ri_fp32_mul #(
    parameter int unsigned STAGES = 3
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    input  logic [31:0] i_a,    // operand a, binary32
    input  logic [31:0] i_b,    // operand b, binary32
    output logic [31:0] o_prod  // fmul(a, b), STAGES enabled cycles later
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned EXS_W = EXP_W + 2;  // signed exponent sum
  localparam int unsigned BIAS = 127;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // Part 1 result: partial products and the unpacked fields.
  typedef struct packed {
    logic                    spec;      // special result in spec_val
    logic [31:0]             spec_val;
    logic                    sign;
    logic [EXS_W-1:0]        exs;       // ea + eb - BIAS, signed
    logic [SIG_W+HALF_W-1:0] pp_lo;     // sig_a * sig_b[11:0]
    logic [SIG_W+HALF_W-1:0] pp_hi;     // sig_a * sig_b[23:12]
  } pp_t;

  // Part 2 result: the exact product.
  typedef struct packed {
    logic              spec;
    logic [31:0]       spec_val;
    logic              sign;
    logic [EXS_W-1:0]  exs;
    logic [PROD_W-1:0] prod;      // in [2^46, 2^48) for normal operands
  } pr_t;

  // ------------------------------------------------------------ part 1: unpack, partials
  pp_t pp_c;

  always_comb begin : p_unpack
    logic [EXP_W-1:0] ea;
    logic [EXP_W-1:0] eb;
    logic             a_zero;
    logic             b_zero;
    logic             a_inf;
    logic             b_inf;
    logic             a_nan;
    logic             b_nan;
    logic [SIG_W-1:0] sa;
    logic [SIG_W-1:0] sb;
    ea         = i_a[30:23];
    eb         = i_b[30:23];
    a_zero     = (ea == '0);  // zero or subnormal (flushed)
    b_zero     = (eb == '0);
    a_inf      = (ea == '1) && (i_a[22:0] == '0);
    b_inf      = (eb == '1) && (i_b[22:0] == '0);
    a_nan      = (ea == '1) && (i_a[22:0] != '0);
    b_nan      = (eb == '1) && (i_b[22:0] != '0);
    sa         = {1'b1, i_a[22:0]};
    sb         = {1'b1, i_b[22:0]};
    pp_c.sign  = i_a[31] ^ i_b[31];
    pp_c.exs   = EXS_W'(ea) + EXS_W'(eb) - EXS_W'(BIAS);
    pp_c.pp_lo = sa * sb[HALF_W-1:0];
    pp_c.pp_hi = sa * sb[SIG_W-1:HALF_W];
    pp_c.spec  = a_nan || b_nan || a_inf || b_inf || a_zero || b_zero;
    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) begin
      pp_c.spec_val = QNAN;
    end else if (a_inf || b_inf) begin
      pp_c.spec_val = {pp_c.sign, 8'hFF, 23'h0};
    end else begin
      pp_c.spec_val = {pp_c.sign, 31'h0};
    end
  end

  pp_t pp_q;

  if (STAGES >= 3) begin : g_reg1
    always_ff @(posedge i_clk) begin
      if (i_en) pp_q <= pp_c;
    end
  end else begin : g_comb1
    assign pp_q = pp_c;
  end

  // ------------------------------------------------------------ part 2: product sum
  pr_t pr_c;

  always_comb begin : p_sum
    pr_c.spec     = pp_q.spec;
    pr_c.spec_val = pp_q.spec_val;
    pr_c.sign     = pp_q.sign;
    pr_c.exs      = pp_q.exs;
    pr_c.prod     = PROD_W'(pp_q.pp_lo) + (PROD_W'(pp_q.pp_hi) << HALF_W);
  end

  pr_t pr_q;

  if (STAGES >= 2) begin : g_reg2
    always_ff @(posedge i_clk) begin
      if (i_en) pr_q <= pr_c;
    end
  end else begin : g_comb2
    assign pr_q = pr_c;
  end

  // ------------------------------------------------------------ part 3: normalize, round
  logic [31:0] res_c;

  ri_fp32_mul_rnd u_rnd (
      .i_prod    (pr_q.prod),
      .i_exs     (pr_q.exs),
      .i_sign    (pr_q.sign),
      .i_spec    (pr_q.spec),
      .i_spec_val(pr_q.spec_val),
      .o_res     (res_c)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) o_prod <= res_c;
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 1 || STAGES > 3) begin : g_bad_stages
    $error("ri_fp32_mul: STAGES must be 1, 2 or 3");
  end

endmodule
