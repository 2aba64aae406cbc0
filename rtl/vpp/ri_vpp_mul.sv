// ri_vpp_mul: the multiplier of one post-processor lane, shared by the integer
// requantization and the binary32 scaling (numerics chapter, Output path). A row takes one
// of them, never both: an INT8 row (INT32 accumulators, INT8 output) forms the exact
// product t = a * mult (INT32 x INT32, 64 bits); a binary32 row (binary32 accumulators:
// BF16 operands or INT4 weights, or BF16 output)
// forms g = fmul(f, scale), bit for bit the common cell ri_fp32_mul (RNE rounding, a
// subnormal input read as zero, results below 2^-126 flushed, canonical NaN, overflow to
// infinity). Both use one array: the operands x and y (a and mult, or the two 24-bit
// significands zero-extended) give the partial products x * y[15:0] and x * y[31:16].
//   part 1 (stage 4): operand select, the two partial products; binary32 sign, exponent
//          sum and special cases
//   part 2 (stage 5): the low 48 bits of the product (the whole binary32 significand
//          product) and its carry
//   part 3 (stage 6): INT8 row, the high 16 bits: o_res = t; binary32 row, normalization,
//          rounding and exponent range (common cell ri_fp32_mul_rnd): o_res[31:0] = g
// Latency: three enabled cycles (i_en[k] loads part k + 1). No stall, no reset: a
// datapath cell; the lane tracks validity.
module ri_vpp_mul (
    input  logic        i_clk,
    input  logic [ 2:0] i_en,   // [k]: load the register after part k + 1
    input  logic        i_fp,   // with i_en[0]: a binary32 row
    input  logic [31:0] i_a,    // INT32 operand a
    input  logic [31:0] i_f,    // binary32 operand f
    input  logic [31:0] i_m,    // multiplier: INT32 mult, or binary32 scale
    output logic [63:0] o_res   // t (INT8 row), or g in [31:0] (binary32 row)
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned PROD_W = 2 * SIG_W;  // binary32 significand product
  localparam int unsigned EXS_W = EXP_W + 2;  // signed exponent sum
  localparam int unsigned HALF = 16;  // split of the multiplier operand
  localparam int unsigned PL_W = 32 + HALF + 1;  // x * y[15:0], signed
  localparam int unsigned PH_W = 32 + HALF;  // x * y[31:16], signed
  localparam int unsigned BIAS = 127;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // Binary32 fields carried beside the product.
  typedef struct packed {
    logic             fp;        // a binary32 row
    logic             spec;      // special result in spec_val
    logic [31:0]      spec_val;
    logic             sign;
    logic [EXS_W-1:0] exs;       // ea + eb - BIAS, signed
  } fpf_t;

  // ------------------------------------------------------------ part 1: partial products
  logic signed [31:0] x;
  logic signed [31:0] y;
  fpf_t               fpf_c;

  always_comb begin : p_unpack
    logic [EXP_W-1:0] ea;
    logic [EXP_W-1:0] eb;
    logic             a_zero;
    logic             b_zero;
    logic             a_inf;
    logic             b_inf;
    logic             a_nan;
    logic             b_nan;
    ea     = i_f[30:23];
    eb     = i_m[30:23];
    a_zero = (ea == '0);  // zero or subnormal (flushed)
    b_zero = (eb == '0);
    a_inf  = (ea == '1) && (i_f[22:0] == '0);
    b_inf  = (eb == '1) && (i_m[22:0] == '0);
    a_nan  = (ea == '1) && (i_f[22:0] != '0);
    b_nan  = (eb == '1) && (i_m[22:0] != '0);
    if (i_fp) begin
      x = {8'h00, 1'b1, i_f[22:0]};
      y = {8'h00, 1'b1, i_m[22:0]};
    end else begin
      x = i_a;
      y = i_m;
    end
    fpf_c.fp   = i_fp;
    fpf_c.sign = i_f[31] ^ i_m[31];
    fpf_c.exs  = EXS_W'(ea) + EXS_W'(eb) - EXS_W'(BIAS);
    fpf_c.spec = a_nan || b_nan || a_inf || b_inf || a_zero || b_zero;
    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) begin
      fpf_c.spec_val = QNAN;
    end else if (a_inf || b_inf) begin
      fpf_c.spec_val = {fpf_c.sign, 8'hFF, 23'h0};
    end else begin
      fpf_c.spec_val = {fpf_c.sign, 31'h0};
    end
  end

  logic signed [PL_W-1:0] pl_r;  // x * y[15:0]
  logic signed [PH_W-1:0] ph_r;  // x * y[31:16]
  fpf_t                   fpf1_r;

  always_ff @(posedge i_clk) begin
    if (i_en[0]) begin
      pl_r   <= x * $signed({1'b0, y[HALF-1:0]});
      ph_r   <= x * $signed(y[31:HALF]);
      fpf1_r <= fpf_c;
    end
  end

  // ------------------------------------------------------------ part 2: low 48 bits
  // t = pl + ph * 2^16; the low 48 bits are the whole significand product of a binary32
  // row (both partial products are then below 2^48).
  logic [   PROD_W:0] lo_sum;
  logic [ PROD_W-1:0] lo_r;  // t[47:0]
  logic               lo_c_r;  // carry out of bit 47
  logic [63-PROD_W:0] pl_hi_r;  // pl[63:48], sign-extended
  logic [63-PROD_W:0] ph_hi_r;  // (ph * 2^16)[63:48]
  fpf_t               fpf2_r;

  assign lo_sum = {1'b0, pl_r[PROD_W-1:0]} + {1'b0, ph_r[PROD_W-HALF-1:0], HALF'(0)};

  always_ff @(posedge i_clk) begin
    if (i_en[1]) begin
      lo_r    <= lo_sum[PROD_W-1:0];
      lo_c_r  <= lo_sum[PROD_W];
      pl_hi_r <= {16{pl_r[PL_W-1]}};  // bit 48 is the sign of pl
      ph_hi_r <= ph_r[PH_W-1-:16];
      fpf2_r  <= fpf1_r;
    end
  end

  // ------------------------------------------------------------ part 3: high word, rounding
  logic [63-PROD_W:0] t_hi;  // t[63:48]
  logic [       31:0] g;  // fmul(f, scale), the rounding step of ri_fp32_mul
  logic [       63:0] res_c;

  assign t_hi = pl_hi_r + ph_hi_r + 16'(lo_c_r);

  ri_fp32_mul_rnd u_rnd (
      .i_prod    (lo_r),
      .i_exs     (fpf2_r.exs),
      .i_sign    (fpf2_r.sign),
      .i_spec    (fpf2_r.spec),
      .i_spec_val(fpf2_r.spec_val),
      .o_res     (g)
  );

  assign res_c = fpf2_r.fp ? {32'h0, g} : {t_hi, lo_r};

  always_ff @(posedge i_clk) begin
    if (i_en[2]) o_res <= res_c;
  end

endmodule
