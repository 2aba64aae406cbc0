// ri_fp_cvt_f2i: binary32 to INT32, f2i(a) of the numerics chapter: round half to even;
// NaN gives 0; values beyond the INT32 range saturate (+inf to 0x7FFFFFFF, -inf to
// 0x80000000); a subnormal input is read as zero.
// Two parts: the significand shifted into 31 integer bits, a guard bit and a sticky
// bit (|a| < 2^31 here; larger magnitudes are flagged for saturation); RNE increment,
// sign and saturation of a rounding that reaches 2^31.
// Latency: STAGES (1..2) cycles of i_en. STAGES = 1 registers after the rounding only;
// 2 also after the shift. No reset: a datapath cell.
module ri_fp_cvt_f2i #(
    parameter int unsigned STAGES = 2
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    input  logic [31:0] i_a,    // binary32
    output logic [31:0] o_i     // f2i(a), STAGES enabled cycles later
);

  typedef struct packed {
    logic        sign;
    logic        zero;    // NaN, or |a| < 0.5 with no rounding up possible
    logic        sat;     // |a| >= 2^31
    logic [30:0] ipart;   // integer part of |a|
    logic        guard;   // the 2^-1 bit
    logic        sticky;  // any bit below it
  } fix_t;

  // ------------------------------------------------------------ part 1: shift
  fix_t fx_c;

  always_comb begin : p_shift
    logic [ 7:0] ex;
    logic [23:0] sig;
    logic [62:0] f;  // |a| * 2^32, for 2^-1 <= |a| < 2^31
    logic [ 5:0] sh;
    ex          = i_a[30:23];
    sig         = {1'b1, i_a[22:0]};
    fx_c.sign   = i_a[31];
    fx_c.zero   = (ex == 8'hFF && i_a[22:0] != '0) || (ex < 8'd126);
    fx_c.sat    = (ex >= 8'd158) && !(ex == 8'hFF && i_a[22:0] != '0);
    // |a| = sig * 2^(ex - 150); times 2^32 is sig << (ex - 118), 8..39 for ex 126..157
    sh          = (ex >= 8'd126 && ex < 8'd158) ? 6'(ex - 8'd118) : 6'd0;
    f           = 63'(sig) << sh;
    fx_c.ipart  = f[62:32];
    fx_c.guard  = f[31];
    fx_c.sticky = |f[30:0];
  end

  fix_t fx_q;

  if (STAGES >= 2) begin : g_reg1
    always_ff @(posedge i_clk) begin
      if (i_en) fx_q <= fx_c;
    end
  end else begin : g_comb1
    assign fx_q = fx_c;
  end

  // ------------------------------------------------------------ part 2: round, saturate
  logic [31:0] res_c;

  always_comb begin : p_round
    logic [31:0] mag;
    mag = {1'b0, fx_q.ipart} + 32'(fx_q.guard && (fx_q.sticky || fx_q.ipart[0]));
    if (fx_q.zero) begin
      res_c = 32'h0;
    end else if (fx_q.sat || mag[31]) begin
      res_c = fx_q.sign ? 32'h8000_0000 : 32'h7FFF_FFFF;
    end else begin
      res_c = fx_q.sign ? (32'd0 - mag) : mag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) o_i <= res_c;
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 1 || STAGES > 2) begin : g_bad_stages
    $error("ri_fp_cvt_f2i: STAGES must be 1 or 2");
  end

endmodule
