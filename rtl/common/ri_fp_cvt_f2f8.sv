// ri_fp_cvt_f2f8: binary32 to FP8, f2f8(a) of the numerics chapter (FP8). i_e5m2 selects
// the format (0 E4M3, 1 E5M2). The value is rounded to nearest even on the format's grid
// (FP8 subnormals produced, not flushed; a tie takes the even fraction); a zero result
// keeps the sign of a; a subnormal binary32 input is read as zero of its sign (it rounds
// to that zero anyway). Overflow (a rounded magnitude above the largest finite value, or
// an infinite input): E4M3 gives +-448 (0x7E); E5M2 gives +-57344 (0x7B), or infinity
// (0x7C) when i_e5m2_inf is set. NaN gives the format's NaN: 0x7F (E4M3), 0x7E (E5M2).
// One path: the 24-bit significand is shifted right by 23 - M (M fraction bits) plus the
// distance below the smallest normal exponent, the kept bits are packed below the target
// exponent (a subnormal packs with exponent field 0), and the RNE increment may carry
// into the exponent field (subnormal to normal, or into the overflow codes).
// Latency: STAGES (0..1) cycles of i_en; 0 is combinational. No reset: a datapath cell.
module ri_fp_cvt_f2f8 #(
    parameter int unsigned STAGES = 1
) (
    input  logic        i_clk,
    input  logic        i_en,        // advance the pipeline
    input  logic [31:0] i_a,         // binary32
    input  logic        i_e5m2,      // output format: 0 E4M3, 1 E5M2
    input  logic        i_e5m2_inf,  // E5M2 overflow: 0 saturate, 1 infinity
    output logic [ 7:0] o_f8         // f2f8(a), STAGES enabled cycles later
);

  localparam int unsigned EXP_W = 8;  // binary32 exponent
  localparam int unsigned FRAC_W = 23;  // binary32 fraction
  localparam int unsigned SIG_W = FRAC_W + 1;  // significand with the hidden bit
  localparam int unsigned EU_W = EXP_W + 2;  // signed unbiased exponent
  localparam int unsigned MAG_W = 8;  // magnitude code with the rounding carry
  localparam int unsigned ET_W = 5;  // biased FP8 exponent (E5M2 width)
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic signed [EU_W-1:0] BIAS32 = EU_W'(127);
  // Format constants: fraction bits, smallest normal and largest finite exponents (1 -
  // bias and the exponent of the largest finite value), bias, largest finite code, NaN.
  localparam int unsigned E4_M = 3;
  localparam int unsigned E5_M = 2;
  localparam logic signed [EU_W-1:0] E4_EMIN = -EU_W'(6);
  localparam logic signed [EU_W-1:0] E5_EMIN = -EU_W'(14);
  localparam logic signed [EU_W-1:0] E4_EMAX = EU_W'(8);
  localparam logic signed [EU_W-1:0] E5_EMAX = EU_W'(15);
  localparam logic signed [EU_W-1:0] E4_BIAS = EU_W'(7);
  localparam logic signed [EU_W-1:0] E5_BIAS = EU_W'(15);
  localparam logic [MAG_W-1:0] E4_MAXC = 8'h7E;  // 448
  localparam logic [MAG_W-1:0] E5_MAXC = 8'h7B;  // 57344
  localparam logic [6:0] E5_INFC = 7'h7C;
  localparam logic [7:0] E4_QNAN = 8'h7F;
  localparam logic [7:0] E5_QNAN = 8'h7E;
  // The grid position is bit SH_MIN + sh of the significand: SH_MIN = 23 - 3 (an E4M3
  // normal result) is fixed by the choice of bits; sh = 3 - M + max(0, emin - eu) is
  // capped at SH_CAP, where every bit, the round bit included, lies below the kept bits.
  localparam int unsigned KEEP_W = E4_M + 1;  // at most four significand bits are kept
  localparam int unsigned SH_MIN = FRAC_W - E4_M;
  localparam int unsigned SH_CAP = SIG_W + 2 - SH_MIN;
  localparam int unsigned SH_W = $clog2(SH_CAP + 1);
  localparam int unsigned WIDE_W = KEEP_W + SH_MIN + SH_CAP;  // kept bits and the rest

  logic [7:0] res_c;

  always_comb begin : p_round
    logic                     sign;
    logic                     a_nan;
    logic                     a_inf;
    logic                     a_zero;
    logic signed [  EU_W-1:0] eu;
    logic signed [  EU_W-1:0] emin;
    logic signed [  EU_W-1:0] emax;
    logic signed [  EU_W-1:0] bias;
    logic signed [  EU_W-1:0] sh_full;
    logic        [  SH_W-1:0] sh;
    logic        [WIDE_W-1:0] wide;
    logic        [KEEP_W-1:0] kept;
    logic                     rnd;
    logic                     sticky;
    logic                     inc;
    logic                     sub;
    logic        [  ET_W-1:0] et;
    logic        [ MAG_W-1:0] mag_t;
    logic        [ MAG_W-1:0] mag;
    logic        [ MAG_W-1:0] maxc;
    logic                     ovf;

    sign    = i_a[31];
    a_nan   = (i_a[30:23] == EXP_MAX) && (i_a[22:0] != '0);
    a_inf   = (i_a[30:23] == EXP_MAX) && (i_a[22:0] == '0);
    a_zero  = (i_a[30:23] == '0);  // zero or subnormal: a zero of its sign
    eu      = $signed({2'b00, i_a[30:23]}) - BIAS32;  // unbiased exponent of a
    emin    = i_e5m2 ? E5_EMIN : E4_EMIN;
    emax    = i_e5m2 ? E5_EMAX : E4_EMAX;
    bias    = i_e5m2 ? E5_BIAS : E4_BIAS;
    maxc    = i_e5m2 ? E5_MAXC : E4_MAXC;
    sub     = (eu < emin);  // below the smallest normal: exponent field 0
    sh_full = i_e5m2 ? EU_W'(E4_M - E5_M) : EU_W'(0);
    if (sub) begin
      sh_full = sh_full + (emin - eu);
    end
    sh     = (sh_full > $signed(EU_W'(SH_CAP))) ? SH_W'(SH_CAP) : SH_W'(sh_full);

    // Kept bits at and above the grid, then the round bit and the sticky bits below it.
    wide   = {1'b1, i_a[FRAC_W-1:0], SH_CAP'(0)} >> sh;
    kept   = wide[WIDE_W-1-:KEEP_W];
    rnd    = wide[WIDE_W-1-KEEP_W];
    sticky = (wide[WIDE_W-2-KEEP_W:0] != '0);
    inc    = rnd && (sticky || kept[0]);

    // Pack below the biased target exponent; the increment may carry into the exponent
    // field (a subnormal becoming the smallest normal, or an overflow code).
    et     = ET_W'(eu + bias);
    if (sub) begin
      mag_t = MAG_W'(kept);
    end else if (i_e5m2) begin
      mag_t = {1'b0, et, kept[E5_M-1:0]};
    end else begin
      mag_t = {1'b0, et[3:0], kept[E4_M-1:0]};
    end
    mag = mag_t + MAG_W'(inc);
    ovf = a_inf || (eu > emax) || (mag > maxc);

    if (a_nan) begin
      res_c = i_e5m2 ? E5_QNAN : E4_QNAN;
    end else if (ovf) begin
      res_c = {sign, (i_e5m2 && i_e5m2_inf) ? E5_INFC : maxc[6:0]};
    end else if (a_zero) begin
      res_c = {sign, 7'h0};
    end else begin
      res_c = {sign, mag[6:0]};
    end
  end

  // ------------------------------------------------------------ pipeline register
  if (STAGES >= 1) begin : g_reg
    always_ff @(posedge i_clk) begin
      if (i_en) o_f8 <= res_c;
    end
  end else begin : g_comb
    assign o_f8 = res_c;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clk;
    assign unused_clk = i_clk ^ i_en;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES > 1) begin : g_bad_stages
    $error("ri_fp_cvt_f2f8: STAGES must be 0 or 1");
  end

`ifndef SYNTHESIS
  // E4M3 gives a NaN only for a NaN input and never the negative NaN; E5M2 gives an
  // infinity only in the infinity mode and only the canonical NaN.
  always_comb begin
    if (!$isunknown({i_a, i_e5m2, i_e5m2_inf, res_c})) begin
      a_e4m3_nan :
      assert (i_e5m2 || (res_c[6:0] != 7'h7F) || (res_c == E4_QNAN))
      else $error("ri_fp_cvt_f2f8: E4M3 NaN other than 0x7F");
      a_e5m2_nan :
      assert (!i_e5m2 || (res_c[6:0] < 7'h7D) || (res_c == E5_QNAN))
      else $error("ri_fp_cvt_f2f8: E5M2 NaN other than 0x7E");
      a_e5m2_sat :
      assert (!i_e5m2 || i_e5m2_inf || (res_c[6:0] != E5_INFC))
      else $error("ri_fp_cvt_f2f8: infinity in the E5M2 saturating mode");
    end
  end
`endif

endmodule
