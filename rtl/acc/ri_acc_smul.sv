// ri_acc_smul: smul(P, s) of the numerics chapter (INT4 weights): the exact product of a
// group partial P (an INT32 integer, or a binary32 value) and a BF16 scale s, rounded once
// to binary32 with RNE. A subnormal P (binary32) or s is read as zero of its sign; a result
// whose magnitude after rounding to 24 bits (unbounded exponent) is below 2^-126 is zero
// of its sign; NaN in or 0 * inf gives 0x7FC00000; inf times a non-zero value is infinity
// of the product's sign, as is a rounded magnitude of at least 2^128. An INT32 P = 0 is
// +0 (the result is a zero of the sign of s).
// Four parts, each followed by a register: A (INT32 only) sign and magnitude of P (32-bit
// negate); B the partial as sign, 32-bit significand normalized to bit 31 and exponent
// (INT32: leading-zero count and shift; binary32: unpack, i_flt enters here); C the exact
// 32 x 8 significand product and the exponent sum with the scale's fields (i_scale enters
// here); D normalize by one bit, RNE increment, exponent range and special values.
// Latency: an INT32 partial on i_int at A gives o_t three cycles later (the cycle after
// the D register is loaded), a binary32 partial on i_flt at B two cycles later; i_en_a..
// i_en_d load the registers after each part. No reset: a datapath cell; the caller tracks
// validity.
module ri_acc_smul (
    input  logic        i_clk,
    // reset: assertions only (the cell has no reset)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_en_a,   // load the A register (an INT32 partial at A)
    input  logic [31:0] i_int,    // INT32 partial, part A
    input  logic        i_en_b,   // load the B register
    input  logic        i_fp,     // part B: the partial is binary32 (i_flt), else the A result
    input  logic [31:0] i_flt,    // binary32 partial, part B
    input  logic        i_en_c,   // load the C register
    input  logic [15:0] i_scale,  // BF16 scale, part C
    input  logic        i_en_d,   // load the D register
    output logic [31:0] o_t       // smul(P, s), the D register
);

  localparam int unsigned NM_W = 32;  // significand of P, normalized to bit NM_W-1
  localparam int unsigned SM_W = 8;  // significand of s with its hidden bit
  localparam int unsigned PR_W = NM_W + SM_W;  // exact significand product, [2^38, 2^40)
  localparam int unsigned SIG_W = 24;  // binary32 significand with its hidden bit
  localparam int unsigned EXS_W = 10;  // signed exponents
  localparam int unsigned LZ_W = $clog2(NM_W + 1);
  localparam int unsigned BIAS = 127;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // ------------------------------------------------------------ A: sign and magnitude
  typedef struct packed {
    logic            sign;
    logic [NM_W-1:0] mag;   // |P|, 2^31 for -2^31
  } a_t;

  a_t a_c;
  a_t a_r;

  assign a_c.sign = i_int[31];
  assign a_c.mag  = i_int[31] ? (NM_W'(0) - i_int) : i_int;

  always_ff @(posedge i_clk) begin
    if (i_en_a) a_r <= a_c;
  end

  // ------------------------------------------------------------ B: normalize or unpack
  typedef struct packed {
    logic                    sign;
    logic                    is_zero;
    logic                    is_inf;
    logic                    is_nan;
    logic [NM_W-1:0]         nm;       // significand, bit NM_W-1 set unless zero or special
    logic signed [EXS_W-1:0] ep;       // unbiased exponent of bit NM_W-1
  } b_t;

  b_t              b_c;
  b_t              b_r;
  logic [LZ_W-1:0] lz;
  logic            mag_zero;

  ri_lzc #(
      .WIDTH(NM_W)
  ) u_lzc (
      .i_data (a_r.mag),
      .o_count(lz),
      .o_zero (mag_zero)
  );

  always_comb begin
    if (i_fp) begin
      b_c.sign    = i_flt[31];
      b_c.is_zero = (i_flt[30:23] == '0);  // zero or subnormal: flushed
      b_c.is_inf  = (i_flt[30:23] == '1) && (i_flt[22:0] == '0);
      b_c.is_nan  = (i_flt[30:23] == '1) && (i_flt[22:0] != '0);
      b_c.nm      = {1'b1, i_flt[22:0], 8'h00};
      b_c.ep      = $signed(EXS_W'(i_flt[30:23])) - $signed(EXS_W'(BIAS));
    end else begin
      b_c.sign    = a_r.sign;
      b_c.is_zero = mag_zero;
      b_c.is_inf  = 1'b0;
      b_c.is_nan  = 1'b0;
      b_c.nm      = a_r.mag << lz;
      b_c.ep      = $signed(EXS_W'(NM_W - 1)) - $signed(EXS_W'(lz));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_b) b_r <= b_c;
  end

  // ------------------------------------------------------------ C: product, exponent sum
  typedef struct packed {
    logic                    spec;      // special result in spec_val
    logic [31:0]             spec_val;
    logic                    sign;
    logic signed [EXS_W-1:0] exs;       // exponent of product bit PR_W-2
    logic [PR_W-1:0]         prod;
  } c_t;

  c_t c_c;
  c_t c_r;

  always_comb begin
    logic            s_zero;
    logic            s_inf;
    logic            s_nan;
    logic [SM_W-1:0] sm;
    s_zero   = (i_scale[14:7] == '0);  // zero or subnormal: flushed
    s_inf    = (i_scale[14:7] == '1) && (i_scale[6:0] == '0);
    s_nan    = (i_scale[14:7] == '1) && (i_scale[6:0] != '0);
    sm       = {1'b1, i_scale[6:0]};
    c_c.sign = b_r.sign ^ i_scale[15];
    c_c.prod = b_r.nm * sm;
    c_c.exs  = b_r.ep + $signed(EXS_W'(i_scale[14:7])) - $signed(EXS_W'(BIAS));
    c_c.spec = b_r.is_zero || b_r.is_inf || b_r.is_nan || s_zero || s_inf || s_nan;
    if (b_r.is_nan || s_nan || (b_r.is_zero && s_inf) || (b_r.is_inf && s_zero)) begin
      c_c.spec_val = QNAN;
    end else if (b_r.is_inf || s_inf) begin
      c_c.spec_val = {c_c.sign, 8'hFF, 23'h0};
    end else begin
      c_c.spec_val = {c_c.sign, 31'h0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_c) c_r <= c_c;
  end

  // ------------------------------------------------------------ D: normalize and round
  logic [31:0] d_c;
  logic [31:0] d_r;

  always_comb begin
    logic        [SIG_W-1:0] mant;
    logic                    guard;
    logic                    sticky;
    logic        [  SIG_W:0] mant_r;
    logic signed [EXS_W-1:0] exr;  // biased exponent of the result
    if (c_r.prod[PR_W-1]) begin
      mant   = c_r.prod[PR_W-1-:SIG_W];
      guard  = c_r.prod[PR_W-1-SIG_W];
      sticky = |c_r.prod[PR_W-2-SIG_W:0];
      exr    = c_r.exs + $signed(EXS_W'(BIAS + 1));
    end else begin
      mant   = c_r.prod[PR_W-2-:SIG_W];
      guard  = c_r.prod[PR_W-2-SIG_W];
      sticky = |c_r.prod[PR_W-3-SIG_W:0];
      exr    = c_r.exs + $signed(EXS_W'(BIAS));
    end
    mant_r = {1'b0, mant} + (SIG_W + 1)'(guard && (sticky || mant[0]));
    if (mant_r[SIG_W]) begin
      exr = exr + $signed(EXS_W'(1));  // rounded up to the next power of two
    end
    if (c_r.spec) begin
      d_c = c_r.spec_val;
    end else if (exr >= $signed(EXS_W'(255))) begin
      d_c = {c_r.sign, 8'hFF, 23'h0};
    end else if (exr <= $signed(EXS_W'(0))) begin
      d_c = {c_r.sign, 31'h0};  // below 2^-126 after rounding: flushed
    end else begin
      d_c = {c_r.sign, exr[7:0], mant_r[SIG_W-2:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_d) d_r <= d_c;
  end
  assign o_t = d_r;

`ifndef SYNTHESIS
  // The normalized significand has its top bit set, so the product is in [2^38, 2^40).
  a_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en_c && !c_c.spec |-> (c_c.prod[PR_W-1:PR_W-2] != 2'b00))
  else $error("ri_acc_smul: partial significand not normalized");
`endif

endmodule
