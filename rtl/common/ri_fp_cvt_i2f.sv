// ri_fp_cvt_i2f: INT32 to binary32, i2f(a) of the numerics chapter: round to nearest
// even (every INT32 is in range, so no overflow or flush; zero gives +0).
// Two parts: sign and magnitude with its leading-zero count; normalizing shift, RNE
// rounding of the 32-bit magnitude to 24 bits and the exponent.
// Latency: STAGES (1..2) cycles of i_en. STAGES = 1 registers after the rounding only;
// 2 also after the leading-zero count. No reset: a datapath cell.
module ri_fp_cvt_i2f #(
    parameter int unsigned STAGES = 2
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    input  logic [31:0] i_a,    // INT32
    output logic [31:0] o_f     // i2f(a), STAGES enabled cycles later
);

  localparam int unsigned LZ_W = 6;

  typedef struct packed {
    logic            sign;
    logic            zero;
    logic [31:0]     mag;
    logic [LZ_W-1:0] lz;
  } mag_t;

  // ------------------------------------------------------------ part 1: magnitude
  mag_t            mg_c;
  logic [LZ_W-1:0] lz_c;

  always_comb begin : p_mag
    mg_c.sign = i_a[31];
    mg_c.mag  = i_a[31] ? (32'd0 - i_a) : i_a;  // -2^31 gives 2^31 as unsigned
    mg_c.zero = (i_a == '0);
    lz_c      = LZ_W'(32);
    for (int i = 0; i < 32; i++) begin
      if (mg_c.mag[i]) lz_c = LZ_W'(31 - i);
    end
    mg_c.lz = lz_c;
  end

  mag_t mg_q;

  if (STAGES >= 2) begin : g_reg1
    always_ff @(posedge i_clk) begin
      if (i_en) mg_q <= mg_c;
    end
  end else begin : g_comb1
    assign mg_q = mg_c;
  end

  // ------------------------------------------------------------ part 2: shift, round
  logic [31:0] res_c;

  always_comb begin : p_round
    logic [31:0] nrm;  // magnitude with its leading one in bit 31
    logic        guard;
    logic        sticky;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 23 is the hidden bit
    logic [24:0] mant_r;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ 7:0] ex;
    nrm    = mg_q.mag << mg_q.lz;
    guard  = nrm[7];
    sticky = |nrm[6:0];
    mant_r = {1'b0, nrm[31:8]} + 25'(guard && (sticky || nrm[8]));
    ex     = 8'(127 + 31) - 8'(mg_q.lz) + 8'(mant_r[24]);
    if (mg_q.zero) begin
      res_c = 32'h0;
    end else begin
      res_c = {mg_q.sign, ex, mant_r[22:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) o_f <= res_c;
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 1 || STAGES > 2) begin : g_bad_stages
    $error("ri_fp_cvt_i2f: STAGES must be 1 or 2");
  end

endmodule
