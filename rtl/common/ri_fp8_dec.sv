// ri_fp8_dec: f8bf(v) of the numerics chapter (FP8): an E4M3 or E5M2 byte to the BF16
// encoding of its value, exactly. Every finite FP8 value, subnormals included, is a zero
// or a normal BF16 value, so nothing rounds or flushes: an FP8 subnormal is normalized
// (its leading one becomes the hidden bit). A zero keeps its sign, an E5M2 infinity gives
// BF16 infinity, every NaN (E4M3 S.1111.111, E5M2 S.11111.mm with mm != 0) gives the
// canonical BF16 NaN 0x7FC0. i_e5m2 selects the format of i_v (0 E4M3, 1 E5M2).
// Latency: STAGES (0..1) cycles of i_en; 0 is combinational. No reset: a datapath cell.
module ri_fp8_dec #(
    parameter int unsigned STAGES = 0
) (
    input  logic        i_clk,
    input  logic        i_en,    // advance the pipeline
    input  logic [ 7:0] i_v,     // FP8 value
    input  logic        i_e5m2,  // format of i_v: 0 E4M3, 1 E5M2
    output logic [15:0] o_bf     // f8bf(v), STAGES enabled cycles later
);

  localparam int unsigned BF_EXP_W = 8;
  localparam int unsigned BF_FRAC_W = 7;
  localparam logic [BF_EXP_W-1:0] BF_EXP_MAX = '1;
  localparam logic [15:0] BF_QNAN = 16'h7FC0;
  // BF16 biased exponent of FP8 exponent field 0 (subnormals, before normalization) and
  // the offset between the two biases for normal values: 127 - 7 and 127 - 15.
  localparam logic [BF_EXP_W-1:0] E4_NORM_OFS = 8'd120;
  localparam logic [BF_EXP_W-1:0] E5_NORM_OFS = 8'd112;
  localparam logic [BF_EXP_W-1:0] E4_SUB_EXP = 8'd120;  // 2^-7: leading one in m[2]
  localparam logic [BF_EXP_W-1:0] E5_SUB_EXP = 8'd112;  // 2^-15: leading one in m[1]

  logic [15:0] e4_c;
  logic [15:0] e5_c;
  logic [15:0] res_c;

  // ------------------------------------------------------------ E4M3: s.eeee.mmm, bias 7
  always_comb begin : p_e4m3
    logic [3:0] e;
    logic [2:0] m;
    e = i_v[6:3];
    m = i_v[2:0];
    if (e == 4'hF && m == 3'h7) begin
      e4_c = BF_QNAN;
    end else if (e != '0) begin
      e4_c = {i_v[7], E4_NORM_OFS + BF_EXP_W'(e), m, (BF_FRAC_W - 3)'(0)};
    end else if (m[2]) begin
      e4_c = {i_v[7], E4_SUB_EXP, m[1:0], (BF_FRAC_W - 2)'(0)};
    end else if (m[1]) begin
      e4_c = {i_v[7], E4_SUB_EXP - 8'd1, m[0], (BF_FRAC_W - 1)'(0)};
    end else if (m[0]) begin
      e4_c = {i_v[7], E4_SUB_EXP - 8'd2, BF_FRAC_W'(0)};
    end else begin
      e4_c = {i_v[7], 15'h0};
    end
  end

  // ------------------------------------------------------------ E5M2: s.eeeee.mm, bias 15
  always_comb begin : p_e5m2
    logic [4:0] e;
    logic [1:0] m;
    e = i_v[6:2];
    m = i_v[1:0];
    if (e == 5'h1F) begin
      e5_c = (m != '0) ? BF_QNAN : {i_v[7], BF_EXP_MAX, BF_FRAC_W'(0)};
    end else if (e != '0) begin
      e5_c = {i_v[7], E5_NORM_OFS + BF_EXP_W'(e), m, (BF_FRAC_W - 2)'(0)};
    end else if (m[1]) begin
      e5_c = {i_v[7], E5_SUB_EXP, m[0], (BF_FRAC_W - 1)'(0)};
    end else if (m[0]) begin
      e5_c = {i_v[7], E5_SUB_EXP - 8'd1, BF_FRAC_W'(0)};
    end else begin
      e5_c = {i_v[7], 15'h0};
    end
  end

  assign res_c = i_e5m2 ? e5_c : e4_c;

  // ------------------------------------------------------------ pipeline register
  if (STAGES >= 1) begin : g_reg
    always_ff @(posedge i_clk) begin
      if (i_en) o_bf <= res_c;
    end
  end else begin : g_comb
    assign o_bf = res_c;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clk;
    assign unused_clk = i_clk ^ i_en;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ------------------------------------------------------------ parameter checks
  if (STAGES > 1) begin : g_bad_stages
    $error("ri_fp8_dec: STAGES must be 0 or 1");
  end

`ifndef SYNTHESIS
  // The result is never a BF16 subnormal, and a NaN result is the canonical one.
  always_comb begin
    if (!$isunknown(res_c)) begin
      a_no_subnormal :
      assert (res_c[14:7] != '0 || res_c[6:0] == '0)
      else $error("ri_fp8_dec: subnormal BF16 result");
      a_nan_canonical :
      assert (res_c[14:7] != BF_EXP_MAX || res_c[6:0] == '0 || res_c == BF_QNAN)
      else $error("ri_fp8_dec: non-canonical NaN");
    end
  end
`endif

endmodule
