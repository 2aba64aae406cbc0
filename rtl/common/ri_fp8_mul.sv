// ri_fp8_mul: fmul8(w, x) of the numerics chapter (FP8): the product of an FP8 weight and
// an FP8 activation, each E4M3 or E5M2 by its own format input, as binary32. Both operands
// are decoded exactly to BF16 (ri_fp8_dec, combinational) and multiplied by ri_bf16_mul:
// FP8 values are zero or normal BF16 values with at most four significant bits, and a
// non-zero product lies in [2^-32, 57344^2], so the product is exact and neither of the
// multiplier's range limits acts. NaN in, or zero times an E5M2 infinity, gives the
// canonical quiet NaN 0x7FC00000; infinity times a non-zero value is infinity of the
// product's sign; a zero product has the sign of w xor x.
// STAGES as ri_bf16_mul: 0 combinational, 1 output register, 2 a register after the
// decode and significand multiply and an output register. i_en advances every register;
// o_p shows the product of the inputs of the STAGES-th last enabled cycle. Datapath only:
// no reset, no handshake.
module ri_fp8_mul #(
    parameter int unsigned STAGES = 1
) (
    input  logic        i_clk,     // clock (registered variants)
    input  logic        i_en,      // advance the pipeline
    input  logic [ 7:0] i_w,       // FP8 weight
    input  logic        i_w_e5m2,  // format of i_w: 0 E4M3, 1 E5M2
    input  logic [ 7:0] i_x,       // FP8 activation
    input  logic        i_x_e5m2,  // format of i_x: 0 E4M3, 1 E5M2
    output logic [31:0] o_p        // binary32 product
);

  logic [15:0] w_bf;
  logic [15:0] x_bf;

  ri_fp8_dec #(
      .STAGES(0)
  ) u_dec_w (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_v   (i_w),
      .i_e5m2(i_w_e5m2),
      .o_bf  (w_bf)
  );

  ri_fp8_dec #(
      .STAGES(0)
  ) u_dec_x (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_v   (i_x),
      .i_e5m2(i_x_e5m2),
      .o_bf  (x_bf)
  );

  ri_bf16_mul #(
      .STAGES(STAGES)
  ) u_mul (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_w  (w_bf),
      .i_x  (x_bf),
      .o_p  (o_p)
  );

  // ------------------------------------------------------------ parameter checks
  if (STAGES > 2) begin : g_stages_check
    $error("ri_fp8_mul: STAGES must be 0, 1 or 2");
  end

`ifndef SYNTHESIS
  // An FP8 product is never a binary32 subnormal (the exactness argument above).
  always_comb begin
    if (!$isunknown(o_p)) begin
      a_no_subnormal :
      assert (o_p[30:23] != '0 || o_p[22:0] == '0)
      else $error("ri_fp8_mul: subnormal product");
    end
  end
`endif

endmodule
