// ri_vpp_lane_fp: binary32 front of one post-processor lane (numerics chapter, Output
// path: binary32 accumulators, BF16 output; FP8 output). Stage k of the lane is the k-th register
// after the row enters; every cell advances while a row of a binary32 layer is anywhere
// in its stages (operand gating), so the data of a row stays aligned with the row
// pipeline:
//   st1-3 binary32 accumulator (layer.fp_acc: BF16 operands or INT4 weights):
//         f = fadd(acc, bias) (ri_fp32_add, 3 stages); INT32 accumulator (INT8
//         operands, INT8 weights): f = i2f(a) of the lane's a = acc + bias (st1), 2 stages
//   st4-6 g = fmul(f, scale) in the lane's multiplier (ri_vpp_mul, shared with the
//         integer requantization): o_f out at stage 3, i_g back at stage 6
//   st7-8 q = f2i(g) (INT8 output, 2 stages); residual g = fadd(g, bf2f(res)) (BF16 or
//         FP8 output with residual; an FP8 element arrives as f8bf(res), so this is
//         f8f(res); 2 stages), else g delayed
// Outputs: o_f at stage 3; o_q (INT32) and o_g (binary32) at stage 8. Latency: 8 cycles
// with the multiplier's three, no stall.
module ri_vpp_lane_fp
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    localparam int unsigned NFP = 8
) (
    input  logic           i_clk,
    input  logic [NFP-1:0] i_fp_vld,  // [k-1]: a binary32 row loads stage k
    // stage 0
    input  logic           i_fp_acc,  // the row's accumulator is binary32
    input  logic [   31:0] i_acc,
    input  logic [   31:0] i_bias,
    // stage 1
    input  logic [   31:0] i_a,       // acc + bias, INT32 (INT32 accumulator)
    // stage 3
    output logic [   31:0] o_f,       // f = fadd(acc, bias) or i2f(a)
    // stage 6
    input  logic [   31:0] i_g,       // g = fmul(f, scale) from the lane multiplier
    input  logic           i_res_en,  // add the residual
    input  logic [   15:0] i_res,     // residual element, BF16 (f8bf of an FP8 element)
    // stage 8
    output logic [   31:0] o_q,       // f2i(g), residual not added
    output logic [   31:0] o_g        // g, residual added when enabled
);

  localparam int unsigned ADD_ST = 3;  // bias adder stages
  localparam int unsigned I2F_ST = 2;
  localparam int unsigned MUL_ST = 3;  // lane multiplier stages
  localparam int unsigned F2I_ST = 2;
  localparam int unsigned RES_ST = 2;

  // Advance a cell while its input stage or any of its internal stages holds a row.
  function automatic logic win(input logic [NFP-1:0] v, input int unsigned first,
                               input int unsigned n);
    logic any;
    any = 1'b0;
    for (int unsigned i = 0; i < NFP; i++) begin
      if (i >= first && i < first + n) any = any | v[i];
    end
    return any;
  endfunction

  // ------------------------------------------------------------ st1-3: f
  logic [    31:0] f_add;
  logic [    31:0] f_cvt;
  logic [ADD_ST:1] fa_r;  // accumulator type beside the cells

  ri_fp32_add #(
      .STAGES(ADD_ST)
  ) u_bias_add (
      .i_clk(i_clk),
      .i_en (win(i_fp_vld, 0, ADD_ST)),
      .i_a  (i_acc),
      .i_b  (i_bias),
      .o_sum(f_add)
  );

  ri_fp_cvt_i2f #(
      .STAGES(I2F_ST)
  ) u_i2f (
      .i_clk(i_clk),
      .i_en (win(i_fp_vld, 1, I2F_ST)),
      .i_a  (i_a),
      .o_f  (f_cvt)
  );

  always_ff @(posedge i_clk) begin
    if (i_fp_vld[0]) fa_r[1] <= i_fp_acc;
    for (int unsigned k = 2; k <= ADD_ST; k++) begin
      if (i_fp_vld[k-1]) fa_r[k] <= fa_r[k-1];
    end
  end

  // ------------------------------------------------------------ st4-6: g = f * scale
  // The product is formed by the lane's multiplier (ri_vpp_mul) from o_f.
  logic [31:0] g6;

  assign o_f = fa_r[ADD_ST] ? f_add : f_cvt;
  assign g6  = i_g;

  // ------------------------------------------------------------ st7-8: f2i, residual
  logic [    31:0]       res_f;
  logic [    31:0]       g_res;
  logic [RES_ST:1][31:0] g_r;  // g without the residual
  logic [RES_ST:1]       ren_r;

  // bf2f: exact widening, a subnormal BF16 value read as zero of its sign
  assign res_f = (i_res[14:7] == 8'h00) ? {i_res[15], 31'h0} : {i_res, 16'h0};

  ri_fp_cvt_f2i #(
      .STAGES(F2I_ST)
  ) u_f2i (
      .i_clk(i_clk),
      .i_en (win(i_fp_vld, 6, F2I_ST)),
      .i_a  (g6),
      .o_i  (o_q)
  );

  ri_fp32_add #(
      .STAGES(RES_ST)
  ) u_res_add (
      .i_clk(i_clk),
      .i_en (win(i_fp_vld, 6, RES_ST)),
      .i_a  (g6),
      .i_b  (res_f),
      .o_sum(g_res)
  );

  always_ff @(posedge i_clk) begin
    if (i_fp_vld[6]) begin
      g_r[1]   <= g6;
      ren_r[1] <= i_res_en;
    end
    for (int unsigned k = 2; k <= RES_ST; k++) begin
      if (i_fp_vld[5+k]) begin
        g_r[k]   <= g_r[k-1];
        ren_r[k] <= ren_r[k-1];
      end
    end
  end

  assign o_g = ren_r[RES_ST] ? g_res : g_r[RES_ST];

  // ------------------------------------------------------------ parameter checks
  if (ADD_ST != I2F_ST + 1 || ADD_ST + MUL_ST + F2I_ST != NFP
      || F2I_ST != RES_ST) begin : g_bad_stages
    $error("ri_vpp_lane_fp: cell latencies do not line up with the lane stages");
  end

endmodule
