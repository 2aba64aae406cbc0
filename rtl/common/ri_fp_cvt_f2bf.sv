// ri_fp_cvt_f2bf: binary32 to BF16, f2bf(a) of the numerics chapter: round to nearest
// even on the low 16 bits; NaN gives 0x7FC0; a value that rounds past the largest finite
// BF16 gives infinity (the rounding carry reaches the exponent field); a subnormal input
// is read as zero of its sign (a normal input cannot round below 2^-126).
// Latency: STAGES (0..1) cycles of i_en; 0 is combinational. No reset: a datapath cell.
module ri_fp_cvt_f2bf #(
    parameter int unsigned STAGES = 1
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    input  logic [31:0] i_a,    // binary32
    output logic [15:0] o_bf    // f2bf(a), STAGES enabled cycles later
);

  localparam logic [15:0] BF_QNAN = 16'h7FC0;

  logic [15:0] res_c;

  always_comb begin : p_round
    logic inc;
    inc = i_a[15] && ((i_a[14:0] != '0) || i_a[16]);
    if (i_a[30:23] == 8'hFF) begin
      res_c = (i_a[22:0] != '0) ? BF_QNAN : i_a[31:16];
    end else if (i_a[30:23] == 8'h00) begin
      res_c = {i_a[31], 15'h0};
    end else begin
      res_c = i_a[31:16] + 16'(inc);  // a carry into the exponent is the correct result
    end
  end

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
    $error("ri_fp_cvt_f2bf: STAGES must be 0 or 1");
  end

endmodule
