// ri_vpp_lane: one post-processor lane, the output path of one accumulator value per cycle
// (numerics chapter, Output path; FP8 output; PWL table). Stages:
//   st1  a = acc + bias (INT32, wraps); d = res - res_zp (residual off: d = 0)
//   st2  u = d * res_mult (exact); a waits for the binary32 front's f (st3)
//   st3  v = (u >>> res_shift) + round; an FP8 residual element becomes f8bf(res)
//   st4-6 the lane multiplier (ri_vpp_mul), shared with the binary32 front: t = a * mult
//        exact (INT8 rows), or g = fmul(f, scale) (binary32 rows)
//   st7  q = t >>> shift, round bit t[shift-1]; q saturated to 26 bits (|v| < 2^23, so
//        the clamped sum cannot change)
//   st8  q, round bit and v wait for the binary32 front (ri_vpp_lane_fp), which gives
//        f2i(g) (binary32 accumulators, INT8 output) and g (BF16 or FP8 output) at st8
//   st9  INT8: y = clamp(q + round + v + out_zp, -128, 127); BF16: y = f2bf(g); FP8:
//        y = f2f8(g) in [7:0]
//   st10 PWL: bp_j <= y for j = 1..63 (keys from ri_vpp_tbl; FP8: f8bf(y)), in groups of 8
//   st11 segment i = sum of the group counts
//   st12 slope_i and offset_i selected
//   st13 INT8: s = slope_i * y exact; BF16: p = bmul(slope_i, y); FP8: bmul(slope_i, f8bf(y))
//   st14-16 INT8: z = clamp(((s + 128) >>> 8) + offset_i); BF16 and FP8: fadd(p,
//        bf2f(offset_i)) (two stages), then z = f2bf(...) or f2f8(...)
//   st17 activation: none; ReLU; clipped ReLU; PWL (z; a BF16 or FP8 NaN y passes)
// Latency: NST (17) cycles. Stage k loads when i_vld[k-1]; no handshake, no stall.
// Parameters arrive at the stage that uses them from the shared row pipeline.
module ri_vpp_lane
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    localparam int unsigned NST = 17,
    localparam int unsigned NE  = PWL_ENTRIES,
    localparam int unsigned KW  = 17
) (
    input  logic                   i_clk,
    input  logic [NST-1:0]         i_vld,        // [k-1]: stage k loads
    // stage 0
    input  logic [   31:0]         i_acc,
    input  logic                   i_poison,
    input  logic [   31:0]         i_bias,
    input  logic                   i_fp_acc,     // binary32 accumulator (layer.fp_acc)
    input  logic                   i_fp,         // the row takes the binary32 front
    input  logic                   i_res_en,     // INT8 output adds the residual
    input  logic [    7:0]         i_res,        // residual element (INT8)
    input  logic [    7:0]         i_res_zp,
    input  logic [   15:0]         i_fres,       // residual element (BF16)
    // stage 1
    input  logic [   15:0]         i_res_mult,
    // stage 2
    input  logic [    4:0]         i_res_shift,
    input  logic                   i_res_f8,     // the residual element is FP8 (FP8 output)
    input  logic                   i_res_e5m2,   // its format: 0 E4M3, 1 E5M2
    // stage 3
    input  logic [   31:0]         i_mult,       // INT32 multiplier, or binary32 scale
    // stage 6
    input  logic [    5:0]         i_shift,
    input  logic                   i_fres_en,    // BF16 output adds the residual
    // stage 8
    input  logic                   i_bf8,        // BF16 output
    input  logic                   i_fq8,        // q comes from f2i (binary32 accumulator)
    input  logic [    7:0]         i_zp8,
    input  logic                   i_f8_8,       // FP8 output
    input  logic                   i_e5m2_8,     // FP8 output format: 0 E4M3, 1 E5M2
    input  logic                   i_inf_8,      // E5M2 overflow: 0 saturate, 1 infinity
    // stages 9 and 11: PWL table (static during the layer)
    input  logic [ NE-1:0][KW-1:0] i_key,
    input  logic [ NE-1:0][  15:0] i_slope,
    input  logic [ NE-1:0][  15:0] i_offset,
    // stage 12
    input  logic                   i_f8_12,      // FP8 output
    input  logic                   i_e5m2_12,
    // stage 15
    input  logic                   i_e5m2_15,
    input  logic                   i_inf_15,
    // stage 16
    input  logic                   i_bf16,       // BF16 output
    input  logic [    1:0]         i_act,
    input  logic [    7:0]         i_zp16,
    input  logic [   15:0]         i_clip_lo,    // INT8 bound in [7:0], or BF16
    input  logic [   15:0]         i_clip_hi,
    input  logic                   i_f8_16,      // FP8 output
    input  logic                   i_e5m2_16,
    input  logic [    7:0]         i_clip_lo8,   // FP8 output: f2f8(bf2f(clip_lo))
    input  logic [    7:0]         i_clip_hi8,
    // stage NST
    output logic [   15:0]         o_y,          // INT8 or FP8 output in [7:0]
    output logic                   o_poison
);

  localparam int unsigned SAT_W = 26;  // width q is saturated to before the sum
  localparam int unsigned NG = NE / 8;  // breakpoint groups of 8
  localparam int unsigned V_FIRST = 4;  // first stage holding v after its round
  localparam int unsigned V_LAST = 8;  // last stage holding v
  localparam int unsigned Q_FIRST = 7;  // first stage holding q
  localparam int unsigned Q_LAST = 8;  // last stage holding q
  localparam int unsigned Y_FIRST = 9;  // first stage holding y
  localparam int unsigned NFP = 8;  // binary32 front stages

  logic [NST:1] pois_r;
  logic [NST:1] fp_r;  // the row takes the binary32 front

  always_ff @(posedge i_clk) begin
    if (i_vld[0]) begin
      pois_r[1] <= i_poison;
      fp_r[1]   <= i_fp;
    end
    for (int unsigned k = 2; k <= NST; k++) begin
      if (i_vld[k-1]) begin
        pois_r[k] <= pois_r[k-1];
        fp_r[k]   <= fp_r[k-1];
      end
    end
  end

  // ------------------------------------------------------------ st1: bias, residual offset
  logic        [31:0] a_r;
  logic signed [ 8:0] d_r;

  always_ff @(posedge i_clk) begin
    if (i_vld[0]) begin
      a_r <= i_acc + i_bias;
      d_r <= i_res_en ? (9'($signed(i_res)) - 9'($signed(i_res_zp))) : 9'sd0;
    end
  end

  // ------------------------------------------------------------ st2-3: residual, a waits
  logic        [31:0] a2_r;
  logic        [31:0] a3_r;
  logic signed [24:0] u_r;  // (res - res_zp) * res_mult, |u| < 2^23
  logic signed [31:0] u_ext;
  logic signed [24:0] v3_r;

  assign u_ext = 32'(u_r);

  always_ff @(posedge i_clk) begin
    if (i_vld[1]) begin
      a2_r <= a_r;
      u_r  <= 25'(d_r * $signed(i_res_mult));
    end
    if (i_vld[2]) begin
      a3_r <= a2_r;
      // (u + 2^(s-1)) >> s = (u >> s) + u[s-1]; cannot overflow 25 bits
      v3_r <= 25'(u_ext >>> i_res_shift) + 25'((i_res_shift != 5'd0) && u_ext[i_res_shift-5'd1]);
    end
  end

  // ------------------------------------------------------------ st4-6: multiplier
  logic [          63:0]       t6;  // t (INT8 row) or g in [31:0] (binary32 row)
  logic [          31:0]       f3;  // binary32 front's f at stage 3
  logic [V_LAST:V_FIRST][24:0] v_r;  // v, carried to stage 8

  ri_vpp_mul u_mul (
      .i_clk(i_clk),
      .i_en (i_vld[5:3]),
      .i_fp (fp_r[3]),
      .i_a  (a3_r),
      .i_f  (f3),
      .i_m  (i_mult),
      .o_res(t6)
  );

  always_ff @(posedge i_clk) begin
    if (i_vld[3]) begin
      v_r[V_FIRST] <= v3_r;
    end
    for (int unsigned k = V_FIRST + 1; k <= V_LAST; k++) begin
      if (i_vld[k-1]) v_r[k] <= v_r[k-1];
    end
  end

  // ------------------------------------------------------------ st7: shift
  logic signed [          63:0]            q_sh;
  logic        [Q_LAST:Q_FIRST][SAT_W-1:0] q_r;  // q saturated, carried to stage 8
  logic        [Q_LAST:Q_FIRST]            rbit_r;

  assign q_sh = $signed(t6) >>> i_shift;

  always_ff @(posedge i_clk) begin
    if (i_vld[Q_FIRST-1]) begin
      if (q_sh > 64'(2 ** (SAT_W - 1) - 1)) begin
        q_r[Q_FIRST] <= SAT_W'(2 ** (SAT_W - 1) - 1);
      end else if (q_sh < -64'(2 ** (SAT_W - 1))) begin
        q_r[Q_FIRST] <= SAT_W'(-(2 ** (SAT_W - 1)));
      end else begin
        q_r[Q_FIRST] <= q_sh[SAT_W-1:0];
      end
      rbit_r[Q_FIRST] <= (i_shift != 6'd0) && t6[i_shift-6'd1];
    end
    for (int unsigned k = Q_FIRST + 1; k <= Q_LAST; k++) begin
      if (i_vld[k-1]) begin
        q_r[k]    <= q_r[k-1];
        rbit_r[k] <= rbit_r[k-1];
      end
    end
  end

  // ------------------------------------------------------------ st1-8: binary32 front
  logic [31:0]       fq8;  // f2i(g)
  logic [31:0]       g8;
  logic [ 6:1][15:0] fres_r;  // BF16 residual element, carried to stage 6

  logic [15:0]       fres_dec;  // f8bf of an FP8 residual element (byte in [7:0])

  ri_fp8_dec #(
      .STAGES(0)
  ) u_res_dec (
      .i_clk (i_clk),
      .i_en  (1'b0),
      .i_v   (fres_r[2][7:0]),
      .i_e5m2(i_res_e5m2),
      .o_bf  (fres_dec)
  );

  // The FP8 element is decoded between stages 2 and 3, where the element only waits.
  always_ff @(posedge i_clk) begin
    if (i_vld[0] && i_fp) fres_r[1] <= i_fres;
    if (i_vld[1] && fp_r[1]) fres_r[2] <= fres_r[1];
    if (i_vld[2] && fp_r[2]) fres_r[3] <= i_res_f8 ? fres_dec : fres_r[2];
    for (int unsigned k = 4; k <= 6; k++) begin
      if (i_vld[k-1] && fp_r[k-1]) fres_r[k] <= fres_r[k-1];
    end
  end

  ri_vpp_lane_fp u_fp (
      .i_clk   (i_clk),
      .i_fp_vld(i_vld[NFP-1:0] & {fp_r[NFP-1:1], i_fp}),
      .i_fp_acc(i_fp_acc),
      .i_acc   (i_acc),
      .i_bias  (i_bias),
      .i_a     (a_r),
      .o_f     (f3),
      .i_g     (t6[31:0]),
      .i_res_en(i_fres_en),
      .i_res   (fres_r[6]),
      .o_q     (fq8),
      .o_g     (g8)
  );

  // ------------------------------------------------------------ st9: INT8 sum, f2bf, f2f8
  logic signed [    SAT_W-1:0]       q_sel;
  logic signed [    SAT_W+1:0]       y_wide;
  logic        [         15:0]       y_bf;
  logic        [          7:0]       y_f8;
  logic        [NST-1:Y_FIRST][15:0] y_r;  // y, carried to the activation stage

  always_comb begin
    if (!i_fq8) begin
      q_sel = $signed(q_r[Q_LAST]);
    end else if ($signed(fq8) > $signed(32'(2 ** (SAT_W - 1) - 1))) begin
      q_sel = SAT_W'(2 ** (SAT_W - 1) - 1);
    end else if ($signed(fq8) < -$signed(32'(2 ** (SAT_W - 1)))) begin
      q_sel = SAT_W'(-(2 ** (SAT_W - 1)));
    end else begin
      q_sel = fq8[SAT_W-1:0];
    end
    y_wide = (SAT_W + 2)'(q_sel) + (SAT_W + 2)'($signed(v_r[V_LAST])) +
        (SAT_W + 2)'($signed(i_zp8)) + (SAT_W + 2)'(rbit_r[Q_LAST] && !i_fq8);
  end

  ri_fp_cvt_f2bf #(
      .STAGES(0)
  ) u_f2bf (
      .i_clk(i_clk),
      .i_en (1'b0),
      .i_a  (g8),
      .o_bf (y_bf)
  );

  ri_fp_cvt_f2f8 #(
      .STAGES(0)
  ) u_f2f8 (
      .i_clk     (i_clk),
      .i_en      (1'b0),
      .i_a       (g8),
      .i_e5m2    (i_e5m2_8),
      .i_e5m2_inf(i_inf_8),
      .o_f8      (y_f8)
  );

  always_ff @(posedge i_clk) begin
    if (i_vld[Y_FIRST-1]) begin
      if (i_f8_8) begin
        y_r[Y_FIRST] <= {8'h00, y_f8};
      end else if (i_bf8) begin
        y_r[Y_FIRST] <= y_bf;
      end else if (y_wide > 127) begin
        y_r[Y_FIRST] <= 16'h007F;
      end else if (y_wide < -128) begin
        y_r[Y_FIRST] <= 16'hFF80;
      end else begin
        y_r[Y_FIRST] <= 16'($signed(y_wide[7:0]));
      end
    end
    for (int unsigned k = Y_FIRST + 1; k < NST; k++) begin
      if (i_vld[k-1]) y_r[k] <= y_r[k-1];
    end
  end

  // ------------------------------------------------------------ st10: breakpoint compare
  logic        [    15:0]      y9;
  logic        [    15:0]      y9_dec;  // f8bf(y) of an FP8 output
  logic                        bf9;  // y9 is compared as a BF16 value
  logic signed [  KW-1:0]      y_key;
  logic        [  NE-1:0]      ge;  // bp_j <= y
  logic        [  NG-1:0][3:0] gcnt_r;
  logic        [NST-1:10]      nan_r;  // BF16 or FP8 y is NaN: no table look-up

  ri_fp8_dec #(
      .STAGES(0)
  ) u_y_dec (
      .i_clk (i_clk),
      .i_en  (1'b0),
      .i_v   (y_r[Y_FIRST][7:0]),
      .i_e5m2(i_e5m2_8),
      .o_bf  (y9_dec)
  );

  // An FP8 value is compared as its BF16 decode, against the BF16 keys of the table.
  assign y9  = i_f8_8 ? y9_dec : y_r[Y_FIRST];
  assign bf9 = i_bf8 || i_f8_8;

  // INT8: the value itself; BF16: signed magnitude as an integer (-0 = +0, a subnormal
  // reads as zero), as the keys.
  always_comb begin
    if (!bf9) begin
      y_key = KW'($signed(y9[7:0]));
    end else if (y9[14:7] == 8'h00) begin
      y_key = '0;
    end else if (y9[15]) begin
      y_key = KW'(0) - KW'(y9[14:0]);
    end else begin
      y_key = KW'(y9[14:0]);
    end
  end

  always_comb begin
    ge[0] = 1'b0;  // entry 0's breakpoint is ignored
    for (int unsigned j = 1; j < NE; j++) begin
      ge[j] = ($signed(i_key[j]) <= y_key);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld[9]) begin
      for (int unsigned g = 0; g < NG; g++) begin
        gcnt_r[g] <= 4'($countones(ge[8*g+:8]));
      end
      nan_r[10] <= bf9 && (y9[14:7] == 8'hFF) && (y9[6:0] != '0);
    end
    for (int unsigned k = 11; k < NST; k++) begin
      if (i_vld[k-1]) nan_r[k] <= nan_r[k-1];
    end
  end

  // ------------------------------------------------------------ st11: segment
  logic [5:0] seg;
  logic [5:0] seg_r;

  always_comb begin
    seg = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      seg = seg + 6'(gcnt_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld[10]) begin
      seg_r <= seg;
    end
  end

  // ------------------------------------------------------------ st12: slope and offset
  logic [15:0] slope_r;
  logic [15:0] off12_r;

  always_ff @(posedge i_clk) begin
    if (i_vld[11]) begin
      slope_r <= i_slope[seg_r];
      off12_r <= i_offset[seg_r];
    end
  end

  // ------------------------------------------------------------ st13: slope product
  logic signed [23:0] sprod_r;
  logic        [15:0] off13_r;
  logic        [31:0] bprod;  // bmul(slope, y), binary32
  logic        [15:0] y12_dec;  // f8bf(y) of an FP8 output

  ri_fp8_dec #(
      .STAGES(0)
  ) u_pwl_dec (
      .i_clk (i_clk),
      .i_en  (1'b0),
      .i_v   (y_r[12][7:0]),
      .i_e5m2(i_e5m2_12),
      .o_bf  (y12_dec)
  );

  always_ff @(posedge i_clk) begin
    if (i_vld[12]) begin
      sprod_r <= $signed(slope_r) * $signed(y_r[12][7:0]);
      off13_r <= off12_r;
    end
  end

  ri_bf16_mul #(
      .STAGES(1)
  ) u_pwl_mul (
      .i_clk(i_clk),
      .i_en (i_vld[12] && fp_r[12]),
      .i_w  (slope_r),
      .i_x  (i_f8_12 ? y12_dec : y_r[12]),
      .o_p  (bprod)
  );

  // ------------------------------------------------------------ st14-16: PWL offset
  logic signed [17:0] z_wide;
  logic        [ 7:0] z8_r   [14:16];
  logic        [31:0] off_f;
  logic        [31:0] zsum;
  logic        [15:0] z16;

  assign z_wide = 18'((sprod_r + 24'sd128) >>> 8) + 18'($signed(off13_r));
  // bf2f of the offset: exact, a subnormal read as zero of its sign
  assign off_f  = (off13_r[14:7] == 8'h00) ? {off13_r[15], 31'h0} : {off13_r, 16'h0};

  always_ff @(posedge i_clk) begin
    if (i_vld[13]) begin
      if (z_wide > 18'sd127) begin
        z8_r[14] <= 8'h7F;
      end else if (z_wide < -18'sd128) begin
        z8_r[14] <= 8'h80;
      end else begin
        z8_r[14] <= z_wide[7:0];
      end
    end
    for (int unsigned k = 15; k <= 16; k++) begin
      if (i_vld[k-1]) z8_r[k] <= z8_r[k-1];
    end
  end

  ri_fp32_add #(
      .STAGES(2)
  ) u_pwl_add (
      .i_clk(i_clk),
      .i_en ((i_vld[13] && fp_r[13]) || (i_vld[14] && fp_r[14])),
      .i_a  (bprod),
      .i_b  (off_f),
      .o_sum(zsum)
  );

  ri_fp_cvt_f2bf #(
      .STAGES(1)
  ) u_pwl_f2bf (
      .i_clk(i_clk),
      .i_en (i_vld[15] && fp_r[15]),
      .i_a  (zsum),
      .o_bf (z16)
  );

  // FP8 output: z = f2f8(...) beside the BF16 rounding
  logic [7:0] z8f;

  ri_fp_cvt_f2f8 #(
      .STAGES(1)
  ) u_pwl_f2f8 (
      .i_clk     (i_clk),
      .i_en      (i_vld[15] && fp_r[15]),
      .i_a       (zsum),
      .i_e5m2    (i_e5m2_15),
      .i_e5m2_inf(i_inf_15),
      .o_f8      (z8f)
  );

  // ------------------------------------------------------------ st17: activation
  logic        [15:0] y16;
  logic signed [ 7:0] y8;
  logic        [15:0] y_act;
  logic        [15:0] y_out_r;
  logic        [15:0] y16_dec;  // f8bf(y) of an FP8 output
  logic        [ 7:0] y_f8act;
  logic        [15:0] t_bf;  // clipped ReLU, FP8: value after the lower bound (BF16)
  logic               lo_sel;
  logic               hi_sel;

  assign y16 = y_r[16];
  assign y8  = $signed(y16[7:0]);

  ri_fp8_dec #(
      .STAGES(0)
  ) u_act_dec (
      .i_clk (i_clk),
      .i_en  (1'b0),
      .i_v   (y16[7:0]),
      .i_e5m2(i_e5m2_16),
      .o_bf  (y16_dec)
  );

  // BF16 comparison by value: -0 = +0, a subnormal reads as zero; a NaN operand is
  // excluded by the caller.
  function automatic logic [16:0] bf_key(input logic [15:0] x);
    logic [16:0] k;
    if (x[14:7] == 8'h00) begin
      k = '0;
    end else if (x[15]) begin
      k = 17'd0 - 17'(x[14:0]);
    end else begin
      k = 17'(x[14:0]);
    end
    return k;
  endfunction
  function automatic logic bf_lt(input logic [15:0] x, input logic [15:0] y);
    return ($signed(bf_key(x)) < $signed(bf_key(y)));
  endfunction
  function automatic logic bf_nan(input logic [14:0] x);
    return (x[14:7] == 8'hFF) && (x[6:0] != '0);
  endfunction

  always_comb begin
    y_act = y16;
    if (!i_bf16) begin
      unique case (act_e'(i_act))
        ACT_RELU: y_act = {8'h00, (y8 < $signed(i_zp16)) ? i_zp16 : y16[7:0]};
        ACT_CLIP: begin
          y_act = (y8 < $signed(i_clip_lo[7:0])) ? {8'h00, i_clip_lo[7:0]} : y16;
          y_act = ($signed(y_act[7:0]) > $signed(i_clip_hi[7:0])) ? {8'h00, i_clip_hi[7:0]} : y_act;
        end
        ACT_PWL:  y_act = {8'h00, z8_r[16]};
        default:  y_act = y16;  // ACT_NONE
      endcase
    end else begin
      unique case (act_e'(i_act))
        ACT_RELU: y_act = (y16[15] && !bf_nan(y16[14:0])) ? 16'h0000 : y16;
        ACT_CLIP: begin
          if (!bf_nan(y16[14:0])) begin
            if (!bf_nan(i_clip_lo[14:0]) && bf_lt(y16, i_clip_lo)) y_act = i_clip_lo;
            if (!bf_nan(i_clip_hi[14:0]) && bf_lt(i_clip_hi, y_act)) y_act = i_clip_hi;
          end
        end
        ACT_PWL:  y_act = nan_r[16] ? y16 : z16;
        default:  y_act = y16;  // ACT_NONE
      endcase
    end
  end

  // FP8 output: the value is compared as f8bf(y) against the BF16 bounds; a selected bound
  // is written as its FP8 conversion, otherwise y keeps its encoding. f2f8 gives only the
  // format's NaN, and f8bf of an FP8 NaN is the BF16 NaN, so NaN passes unchanged.
  always_comb begin
    lo_sel = !bf_nan(y16_dec[14:0]) && !bf_nan(i_clip_lo[14:0]) && bf_lt(y16_dec, i_clip_lo);
    t_bf   = lo_sel ? i_clip_lo : y16_dec;
    hi_sel = !bf_nan(y16_dec[14:0]) && !bf_nan(i_clip_hi[14:0]) && bf_lt(i_clip_hi, t_bf);
    unique case (act_e'(i_act))
      ACT_RELU: y_f8act = (y16[7] && !bf_nan(y16_dec[14:0])) ? 8'h00 : y16[7:0];
      ACT_CLIP: y_f8act = hi_sel ? i_clip_hi8 : (lo_sel ? i_clip_lo8 : y16[7:0]);
      ACT_PWL:  y_f8act = nan_r[16] ? y16[7:0] : z8f;
      default:  y_f8act = y16[7:0];  // ACT_NONE
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_vld[NST-1]) begin
      y_out_r <= i_f8_16 ? {8'h00, y_f8act} : y_act;
    end
  end

  assign o_y      = y_out_r;
  assign o_poison = pois_r[NST];

endmodule
