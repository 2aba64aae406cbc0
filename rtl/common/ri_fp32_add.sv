// ri_fp32_add: binary32 addition fadd(a, b) as the numerics chapter defines it: round to
// nearest even; a subnormal input is read as zero of its sign; a result whose magnitude
// after rounding (unbounded exponent) is below 2^-126 becomes zero of its sign; NaN in or
// inf + -inf gives the canonical NaN 0x7FC00000; an exact zero sum of operands of opposite
// sign is +0 and -0 + -0 is -0; overflow gives infinity of the result's sign.
// Three parts: align (swap by exponent, shift the smaller significand with guard, round
// and sticky bits), add (28-bit add or subtract; with equal exponents the reversed
// difference is formed in parallel, so the magnitude never needs a negation), normalize
// and round (leading-zero count, shift, RNE increment, exponent range).
// Latency: STAGES (1..3) cycles of i_en. STAGES = 1 registers after the rounding only;
// 2 after the add and the rounding; 3 after each part. i_en advances every register of
// the pipeline together. No reset: a datapath cell; the caller tracks validity.
module ri_fp32_add #(
    parameter int unsigned STAGES = 2
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    input  logic [31:0] i_a,    // operand a, binary32
    input  logic [31:0] i_b,    // operand b, binary32
    output logic [31:0] o_sum   // fadd(a, b), STAGES enabled cycles later
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;  // significand with the hidden bit
  localparam int unsigned EXT_W = SIG_W + 3;  // with guard, round and sticky bits
  localparam int unsigned MAG_W = EXT_W + 1;  // with the carry bit
  localparam int unsigned LZ_W = $clog2(EXT_W + 1);
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam int unsigned SH_MAX = EXT_W;  // a shift this large moves all into sticky

  // Align result: the larger-exponent operand x, the aligned smaller one y.
  typedef struct packed {
    logic             spec;      // special result (NaN or infinity) in spec_val
    logic [31:0]      spec_val;
    logic             sx;        // sign of x
    logic             sy;        // sign of y
    logic             zsign;     // sign of an exact zero sum
    logic [EXP_W-1:0] ex;        // exponent of x (0 only when both are zero)
    logic [SIG_W-1:0] mx;        // significand of x
    logic [SIG_W-1:0] my;        // significand of y, unshifted (equal exponents)
    logic [EXT_W-1:0] y_al;      // y shifted right by ex - ey, sticky in bit 0
    logic             eq_lt;     // equal exponents and mx < my
  } aln_t;

  // Add result: magnitude of the exact (sticky-compressed) sum.
  typedef struct packed {
    logic             spec;
    logic [31:0]      spec_val;
    logic             sign;
    logic             zsign;
    logic [EXP_W-1:0] ex;
    logic [MAG_W-1:0] mag;       // bit EXT_W-1 has the weight of x's hidden bit
  } sum_t;

  // ------------------------------------------------------------ align
  aln_t aln_c;

  always_comb begin : p_align
    logic                   sa;
    logic                   sb;
    logic [      EXP_W-1:0] ea;
    logic [      EXP_W-1:0] eb;
    logic [     FRAC_W-1:0] fa;
    logic [     FRAC_W-1:0] fb;
    logic                   za;
    logic                   zb;
    logic                   ia;
    logic                   ib;
    logic                   na;
    logic                   nb;
    logic [      SIG_W-1:0] ma;
    logic [      SIG_W-1:0] mb;
    logic                   swap;
    logic [      EXP_W-1:0] ey;
    logic [      EXP_W-1:0] dexp;
    logic [       LZ_W-1:0] sh;
    logic [EXT_W+SIG_W-1:0] wide;

    sa             = i_a[31];
    sb             = i_b[31];
    ea             = i_a[30:23];
    eb             = i_b[30:23];
    fa             = i_a[22:0];
    fb             = i_b[22:0];
    za             = (ea == '0);  // zero or subnormal: read as zero of the same sign
    zb             = (eb == '0);
    ia             = (ea == EXP_MAX) && (fa == '0);
    ib             = (eb == EXP_MAX) && (fb == '0);
    na             = (ea == EXP_MAX) && (fa != '0);
    nb             = (eb == EXP_MAX) && (fb != '0);
    ma             = za ? '0 : {1'b1, fa};
    mb             = zb ? '0 : {1'b1, fb};

    aln_c.spec     = na || nb || ia || ib;
    aln_c.spec_val = QNAN;
    if (!(na || nb) && !(ia && ib && (sa != sb))) begin
      aln_c.spec_val = ia ? {sa, EXP_MAX, 23'h0} : {sb, EXP_MAX, 23'h0};
    end
    aln_c.zsign   = sa && sb;

    // Swap by exponent only (an 8-bit compare); equal exponents keep the order and the
    // add part picks the non-negative difference.
    swap          = (eb > ea);
    aln_c.sx      = swap ? sb : sa;
    aln_c.sy      = swap ? sa : sb;
    aln_c.ex      = swap ? eb : ea;
    ey            = swap ? ea : eb;
    aln_c.mx      = swap ? mb : ma;
    aln_c.my      = swap ? ma : mb;
    dexp          = aln_c.ex - ey;
    aln_c.eq_lt   = (dexp == '0) && (aln_c.mx < aln_c.my);

    sh            = (dexp >= EXP_W'(SH_MAX)) ? LZ_W'(SH_MAX) : LZ_W'(dexp);
    wide          = {aln_c.my, 3'b000, SIG_W'(0)} >> sh;
    aln_c.y_al    = wide[EXT_W+SIG_W-1:SIG_W];
    aln_c.y_al[0] = wide[SIG_W] | (wide[SIG_W-1:0] != '0);
  end

  // ------------------------------------------------------------ add
  aln_t aln_q;
  sum_t sum_c;

  always_comb begin : p_add
    logic             esub;
    logic [MAG_W-1:0] xe;
    logic [MAG_W-1:0] ye;
    logic [SIG_W-1:0] rev;

    esub           = aln_q.sx ^ aln_q.sy;
    xe             = {1'b0, aln_q.mx, 3'b000};
    ye             = {1'b0, aln_q.y_al};
    // Equal exponents: no bit was shifted out, so my - mx is exact; formed beside the
    // main adder so that no negation follows it.
    rev            = aln_q.my - aln_q.mx;
    sum_c.spec     = aln_q.spec;
    sum_c.spec_val = aln_q.spec_val;
    sum_c.zsign    = aln_q.zsign;
    sum_c.ex       = aln_q.ex;
    if (esub && aln_q.eq_lt) begin
      sum_c.mag  = {1'b0, rev, 3'b000};
      sum_c.sign = aln_q.sy;
    end else begin
      sum_c.mag  = esub ? (xe - ye) : (xe + ye);
      sum_c.sign = aln_q.sx;
    end
  end

  // ------------------------------------------------------------ normalize and round
  sum_t            sum_q;
  logic [    31:0] res_c;
  logic [LZ_W-1:0] lz;
  logic            lz_zero;

  ri_lzc #(
      .WIDTH(EXT_W)
  ) u_lzc (
      .i_data (sum_q.mag[EXT_W-1:0]),
      .o_count(lz),
      .o_zero (lz_zero)
  );

  always_comb begin : p_round
    logic        [EXT_W-1:0] norm;
    logic signed [EXP_W+2:0] e;
    logic                    rnd_up;
    logic        [  SIG_W:0] sig;

    // Normalize so that bit EXT_W-1 is the leading one. A carry shifts right by one
    // (the dropped bit joins the sticky bit); otherwise shift left by the zero count,
    // which exceeds one only for equal or adjacent exponents, where nothing was lost.
    if (sum_q.mag[MAG_W-1]) begin
      norm = {sum_q.mag[MAG_W-1:2], sum_q.mag[1] | sum_q.mag[0]};
      e    = $signed({3'b000, sum_q.ex}) + 11'sd1;
    end else begin
      norm = sum_q.mag[EXT_W-1:0] << lz;
      e    = $signed({3'b000, sum_q.ex}) - $signed({{(EXP_W + 3 - LZ_W) {1'b0}}, lz});
    end
    // Round to nearest even on guard (bit 2), round and sticky (bits 1:0).
    rnd_up = norm[2] && (norm[3] || norm[1] || norm[0]);
    sig    = {1'b0, norm[EXT_W-1:3]} + (SIG_W + 1)'(rnd_up);
    if (sig[SIG_W]) begin
      e = e + 11'sd1;  // significand rounded up to 2.0; its fraction bits are zero
    end

    if (sum_q.spec) begin
      res_c = sum_q.spec_val;
    end else if (!sum_q.mag[MAG_W-1] && lz_zero) begin
      res_c = {sum_q.zsign, 31'h0};  // exact zero
    end else if (e >= 11'sd255) begin
      res_c = {sum_q.sign, EXP_MAX, 23'h0};  // overflow
    end else if (e <= 11'sd0) begin
      res_c = {sum_q.sign, 31'h0};  // below 2^-126 after rounding: flushed
    end else begin
      res_c = {sum_q.sign, e[EXP_W-1:0], sig[FRAC_W-1:0]};
    end
  end

  // ------------------------------------------------------------ pipeline registers
  if (STAGES == 3) begin : g_r1
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        aln_q <= aln_c;
      end
    end
  end else begin : g_c1
    assign aln_q = aln_c;
  end

  if (STAGES >= 2) begin : g_r2
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        sum_q <= sum_c;
      end
    end
  end else begin : g_c2
    assign sum_q = sum_c;
  end

  logic [31:0] res_q;
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      res_q <= res_c;
    end
  end
  assign o_sum = res_q;

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 1 || STAGES > 3) begin : g_bad_stages
    $error("ri_fp32_add: STAGES must be 1, 2 or 3");
  end

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_en))
  else $error("ri_fp32_add: i_en unknown");

  // Leading-zero count, checked on the edge that registers a result computed from it (the
  // counter is combinational: these sample its settled output, not its evaluation order).
  logic [EXT_W-1:0] lz_in;
  logic             lz_chk;
  assign lz_in  = sum_q.mag[EXT_W-1:0];
  assign lz_chk = i_en && !$isunknown(lz_in);

  a_lzc_zero :
  assert property (@(posedge i_clk) lz_chk |-> lz_zero == (lz_in == '0))
  else $error("ri_fp32_add: zero flag of the leading-zero count disagrees with its input");

  a_lzc_full :
  assert property (@(posedge i_clk) lz_chk |-> lz_zero == (32'(lz) == EXT_W))
  else $error("ri_fp32_add: leading-zero count and its zero flag disagree");

  a_lzc_lead :
  assert property (@(posedge i_clk) lz_chk && 32'(lz) < EXT_W |-> lz_in[EXT_W-1-32'(lz)])
  else $error("ri_fp32_add: leading-zero count does not stop at a one");

  a_lzc_above :
  assert property (@(posedge i_clk) lz_chk && lz != '0 |-> (lz_in >> (EXT_W - 32'(lz))) == '0)
  else $error("ri_fp32_add: leading-zero count passes over a one");
`endif

endmodule
