// ri_tb_model: model-only testbench (no DUT). Runs random small INT8 and BF16 layers of
// every mode and sparsity pattern through the reference model, checks the BBCSR encoder
// against the decoder, the INT8 and BF16 grouping rules against their definitions, the
// binary32 / BF16 operations, requantization, output paths and pooling against
// hand-computed cases and the binary32 operations against the floating-point cell
// bench's C reference on random operands, runs every feature (operand type, output
// format, activation, residual, pool kind) once, checks the BF16 alignment check codes
// and the command-overlap hazard flag on hand-made descriptors, and dumps each layer (input,
// weights, accumulators; BF16 layers also f2bf and the BF16 output) to the file given by
// +DUMP=<file> for the cross-check (dv/py/xcheck.py: onnxruntime, ml-dtypes, numpy).
// INT4 weights: smul against hand-computed cases and (partials below 2^24) the C
// reference, the INT4 descriptor checks (0x70..0x73, 0x5C, reserved fields) and the
// INT4 VAL_BYTES check on hand-made cases, random W4A8 and W4A16 layers (image round
// trip, value bytes, nz_macs; dumped as QLAYER records), and INT4 band streaming against
// the resident run of the same layer.
// FP8 (ri_tb_model_fp8.svh): the FP8 descriptor rules, hand-computed quad sums and output
// cases, random FP8 layers of every format pair and output format and FP8 outputs of the
// other operand types; FP8-operand layers go to +DUMP8=<file> (dv/py/xcheck_fp8_layers.py).
// +LAYERS=<n> / +BF_LAYERS=<n> / +Q_LAYERS=<n> / +F8_LAYERS=<n> set the number of random
// layers, +SEED=<n> the seed.
`timescale 1ps / 1ps
module ri_tb_model;
  import "DPI-C" function int unsigned ri_ref_fadd(int unsigned a, int unsigned b);
  import "DPI-C" function int unsigned ri_ref_fmul(int unsigned a, int unsigned b);
  import "DPI-C" function int unsigned ri_ref_bmul(shortint unsigned w, shortint unsigned x);
  import "DPI-C" function int unsigned ri_ref_i2f(int a);
  import "DPI-C" function shortint unsigned ri_ref_f2bf(int unsigned a);
  import "DPI-C" function int ri_ref_f2i(int unsigned a);
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;

  // Requantization cases: acc, bias, mult, shift, zp, lo, hi, act, expected.
  task automatic check_requant();
    int cases[12][9] = '{
        '{3, 0, 1, 1, 0, -128, 127, 0, 2},  // 1.5 rounds up
        '{-3, 0, 1, 1, 0, -128, 127, 0, -1},  // -1.5 rounds toward +inf
        '{-5, 0, 1, 1, 0, -128, 127, 0, -2},  // -2.5 -> -2
        '{1000, 0, 1, 0, 0, -128, 127, 0, 127},  // shift 0, saturate high
        '{-1000, 0, 1, 0, 0, -128, 127, 0, -128},  // saturate low
        '{100, 24, 1 << 30, 31, 0, -128, 127, 0, 62},  // (124 * 2^30 + 2^30) >> 31
        '{3, 0, 1, 0, 5, -128, 127, 1, 8},  // zp added before ReLU
        '{-20, 0, 1, 0, 5, -128, 127, 1, 5},  // ReLU clamps at zp
        '{-50, 0, 1, 0, 0, -10, 20, 2, -10},  // clip low
        '{50, 0, 1, 0, 0, -10, 20, 2, 20},  // clip high
        '{2147483647, 1, 1, 0, 0, -128, 127, 0, -128},  // INT32 wrap of acc + bias
        '{-2147483648, 0, -2147483648, 63, 0, -128, 127, 0, 1}  // 2^62 product, no overflow
    };
    foreach (cases[i]) begin
      byte y = ri_ref_model::requant(
          cases[i][0],
          cases[i][1],
          cases[i][2],
          cases[i][3],
          byte'(cases[i][4]),
          byte'(cases[i][5]),
          byte'(cases[i][6]),
          cases[i][7]
      );
      if (y != byte'(cases[i][8]))
        ri_log::error($sformatf("requant case %0d: got %0d expected %0d", i, y, cases[i][8]));
    end
  endtask

  // Binary32 / BF16 operation cases (numerics chapter, Binary32 operations): op, a, b,
  // expected. Ops: 0 fadd, 1 fmul, 2 bmul, 3 i2f, 4 f2bf, 5 f2i, 6 bf2f.
  task automatic check_fp();
    bit [31:0] cases[][4] = '{
        '{0, 32'h3F800000, 32'h3F800000, 32'h40000000},  // 1 + 1
        '{0, 32'h3F800000, 32'hBF800000, 32'h00000000},  // exact cancellation: +0
        '{0, 32'h80000000, 32'h80000000, 32'h80000000},  // -0 + -0 = -0
        '{0, 32'h00000000, 32'h80000000, 32'h00000000},  // +0 + -0 = +0
        '{0, 32'h7F800000, 32'hFF800000, 32'h7FC00000},  // inf - inf: canonical NaN
        '{0, 32'h7F800001, 32'h3F800000, 32'h7FC00000},  // signalling NaN in
        '{0, 32'hFFC12345, 32'h7F800000, 32'h7FC00000},  // NaN payload dropped
        '{0, 32'h7F7FFFFF, 32'h7F7FFFFF, 32'h7F800000},  // overflow
        '{0, 32'hFF7FFFFF, 32'hFF7FFFFF, 32'hFF800000},
        '{0, 32'h00400000, 32'h3F800000, 32'h3F800000},  // subnormal input flushed
        '{0, 32'h00400000, 32'h00400000, 32'h00000000},
        '{0, 32'h80400000, 32'h80000000, 32'h80000000},  // -sub + -0 = -0
        '{0, 32'h00800001, 32'h80800000, 32'h00000000},  // result 2^-149 flushed to +0
        '{0, 32'h80800001, 32'h00800000, 32'h80000000},  // flushed to -0
        '{0, 32'h3F800000, 32'h33800000, 32'h3F800000},  // 1 + 2^-24: tie to even
        '{0, 32'h3F800001, 32'h33800000, 32'h3F800002},  // tie to even, up
        '{0, 32'h3F800000, 32'h33800001, 32'h3F800001},  // above the tie
        '{0, 32'h4B000001, 32'h3F000000, 32'h4B000002},
        '{0, 32'h3F800000, 32'h0D800000, 32'h3F800000},  // far below: sticky only
        '{0, 32'h3F800000, 32'hA7800000, 32'h3F800000},  // 1 - 2^-48 rounds to 1
        '{0, 32'h3F800001, 32'hBF800000, 32'h34000000},  // cancellation to 2^-23
        '{0, 32'h00FFFFFF, 32'h80800000, 32'h00000000},  // normal - normal below 2^-126
        '{1, 32'h3F800000, 32'h40000000, 32'h40000000},
        '{1, 32'h00000000, 32'h7F800000, 32'h7FC00000},  // 0 * inf
        '{1, 32'h00000001, 32'h7F800000, 32'h7FC00000},  // subnormal * inf = 0 * inf
        '{1, 32'h7F000000, 32'h40000000, 32'h7F800000},  // 2^128: overflow
        '{1, 32'h00800000, 32'h3F000000, 32'h00000000},  // 2^-127: flush
        '{1, 32'h80800000, 32'h3F000000, 32'h80000000},
        '{1, 32'h3F7FFFFF, 32'h00800000, 32'h00000000},  // below 2^-126 before rounding
        '{1, 32'h3F800001, 32'h3F800001, 32'h3F800002},  // 1 + 2^-22 + 2^-46
        '{1, 32'h3FFFFFFF, 32'h3FFFFFFF, 32'h407FFFFE},
        '{1, 32'hC0000000, 32'h3F800000, 32'hC0000000},
        '{2, 32'h3F80, 32'h4000, 32'h40000000},
        '{2, 32'h3FC0, 32'h3FC0, 32'h40100000},  // 2.25
        '{2, 32'h3F81, 32'h3F81, 32'h3F820200},  // exact 16-bit significand product
        '{2, 32'h0001, 32'h3F80, 32'h00000000},  // subnormal weight flushed
        '{2, 32'h8001, 32'h3F80, 32'h80000000},
        '{2, 32'h7F80, 32'h0000, 32'h7FC00000},  // inf * 0
        '{2, 32'h7F80, 32'h0001, 32'h7FC00000},  // inf * subnormal
        '{2, 32'h7F00, 32'h4000, 32'h7F800000},  // 2^128
        '{2, 32'h0080, 32'h3F00, 32'h00000000},  // 2^-127
        '{2, 32'h0080, 32'hBF80, 32'h80800000},
        '{2, 32'h7FC0, 32'h3F80, 32'h7FC00000},
        '{2, 32'hFF81, 32'h3F80, 32'h7FC00000},
        '{3, 32'h00000000, 0, 32'h00000000},
        '{3, 32'h00000001, 0, 32'h3F800000},
        '{3, 32'hFFFFFFFF, 0, 32'hBF800000},
        '{3, 32'h01000001, 0, 32'h4B800000},  // 2^24 + 1: tie to even
        '{3, 32'h01000003, 0, 32'h4B800002},  // 2^24 + 3: tie to even, up
        '{3, 32'h7FFFFFFF, 0, 32'h4F000000},
        '{3, 32'h80000000, 0, 32'hCF000000},
        '{4, 32'h3F808000, 0, 32'h3F80},  // tie, even
        '{4, 32'h3F818000, 0, 32'h3F82},  // tie, up to even
        '{4, 32'h3F808001, 0, 32'h3F81},
        '{4, 32'h3F807FFF, 0, 32'h3F80},
        '{4, 32'h7F7FFFFF, 0, 32'h7F80},  // past the largest finite BF16
        '{4, 32'hFF7F8000, 0, 32'hFF80},
        '{4, 32'h7F7F7FFF, 0, 32'h7F7F},
        '{4, 32'h7FC00001, 0, 32'h7FC0},
        '{4, 32'hFF800001, 0, 32'h7FC0},
        '{4, 32'hFF800000, 0, 32'hFF80},
        '{4, 32'h00400000, 0, 32'h0000},
        '{4, 32'h80400000, 0, 32'h8000},
        '{5, 32'h3F000000, 0, 32'h00000000},  // 0.5 -> 0
        '{5, 32'h3FC00000, 0, 32'h00000002},  // 1.5 -> 2
        '{5, 32'h40200000, 0, 32'h00000002},  // 2.5 -> 2
        '{5, 32'hBFC00000, 0, 32'hFFFFFFFE},  // -1.5 -> -2
        '{5, 32'h3F400000, 0, 32'h00000001},  // 0.75 -> 1
        '{5, 32'h3EFFFFFF, 0, 32'h00000000},
        '{5, 32'h4EFFFFFF, 0, 32'h7FFFFF80},
        '{5, 32'h4F000000, 0, 32'h7FFFFFFF},  // 2^31 saturates
        '{5, 32'hCF000000, 0, 32'h80000000},
        '{5, 32'hCF000001, 0, 32'h80000000},
        '{5, 32'h7F800000, 0, 32'h7FFFFFFF},
        '{5, 32'hFF800000, 0, 32'h80000000},
        '{5, 32'h7FC00000, 0, 32'h00000000},  // NaN -> 0
        '{5, 32'h00400000, 0, 32'h00000000},
        '{6, 32'h3F80, 0, 32'h3F800000},
        '{6, 32'h0001, 0, 32'h00000000},
        '{6, 32'h8001, 0, 32'h80000000},
        '{6, 32'hFF80, 0, 32'hFF800000}
    };
    foreach (cases[i]) begin
      bit [31:0] a = cases[i][1];
      bit [31:0] b = cases[i][2];
      bit [31:0] got;
      case (cases[i][0])
        0: got = ri_fp::fadd(a, b);
        1: got = ri_fp::fmul(a, b);
        2: got = ri_fp::bmul(a[15:0], b[15:0]);
        3: got = ri_fp::i2f(int'(a));
        4: got = 32'(ri_fp::f2bf(a));
        5: got = 32'(ri_fp::f2i(a));
        default: got = ri_fp::bf2f(a[15:0]);
      endcase
      if (got != cases[i][3])
        ri_log::error($sformatf("fp case %0d (op %0d %08h %08h): got %08h expected %08h", i,
                                cases[i][0], a, b, got, cases[i][3]));
      // commutative operations
      if (cases[i][0] <= 1) begin
        bit [31:0] g2 = (cases[i][0] == 0) ? ri_fp::fadd(b, a) : ri_fp::fmul(b, a);
        if (g2 != got) ri_log::error($sformatf("fp case %0d is not commutative", i));
      end
    end
    // from_real round trip of the generators
    if (ri_fp::from_real(1.5) != 32'h3FC00000 || ri_fp::from_real(-0.1) != 32'hBDCCCCCD ||
        ri_fp::to_real(32'h40490FDB) < 3.14159 || ri_fp::to_real(32'h40490FDB) > 3.1416)
      ri_log::error("from_real / to_real");
  endtask

  // Random binary32 and BF16 operands (with subnormal, infinite, NaN, huge and nearly
  // cancelling values) against the independent C reference of the floating-point cell
  // bench (built on the host's double arithmetic): fadd, fmul, bmul, f2bf, i2f and f2i.
  function automatic bit [31:0] fp_rnd();
    bit [31:0] v = $urandom;
    case ($urandom_range(7))
      0: v[30:23] = 8'($urandom_range(3));
      1: v[30:23] = 8'hFF;
      2: v[30:23] = 8'(250 + $urandom_range(5));
      3: v[22:0] = 0;
      default: ;
    endcase
    return v;
  endfunction

  task automatic check_fp_random(int n);
    int bad = 0;
    for (int i = 0; i < n; i++) begin
      bit [31:0] a = fp_rnd();
      bit [31:0] b = ($urandom_range(3) == 0) ?
          {~a[31], a[30:23] - 8'($urandom_range(30)), 23'($urandom)} : fp_rnd();
      bit [31:0] g[6];
      bit [31:0] e[6];
      // f2i on values around the INT32 range and the rounding points
      bit [31:0] c = {a[31], 8'(120 + $urandom_range(40)), a[22:0]};
      g = '{ri_fp::fadd(a, b), ri_fp::fmul(a, b), ri_fp::bmul(a[15:0], b[31:16]),
            32'(ri_fp::f2bf(a)), ri_fp::i2f(int'(b)), 32'(ri_fp::f2i(c))};
      e = '{ri_ref_fadd(a, b), ri_ref_fmul(a, b), ri_ref_bmul(a[15:0], b[31:16]),
            32'(ri_ref_f2bf(a)), ri_ref_i2f(int'(b)), 32'(ri_ref_f2i(c))};
      foreach (g[j])
        if (g[j] != e[j] && ++bad <= 10)
          ri_log::error($sformatf("fp random op %0d a=%08h b=%08h: model %08h C reference %08h",
                                  j, a, b, g[j], e[j]));
    end
    ri_log::info($sformatf("%0d random operand pairs against the C reference, %0d differ", n,
                           bad));
  endtask

  // Output path cases: BF16-operand INT8 conversion, residual, INT8 and BF16 tables,
  // BF16 ReLU and clipped ReLU.
  task automatic check_outpath();
    ri_pwl_s t;
    int      seg;
    byte     y8;
    bit [15:0] y16;
    // INT8 table: bp1 = -10, bp2..63 = 100; entry 0 slope 0.5, entry 1 slope 1 offset 5,
    // entry 63 slope 2 offset 100
    for (int j = 0; j < 64; j++) begin
      t.bp[j] = (j == 1) ? 16'hFFF6 : 16'd100;
      t.slope[j] = (j == 0) ? 16'h0080 : (j == 1) ? 16'h0100 : 16'h0200;
      t.off[j] = (j == 0) ? 16'h0 : (j == 1) ? 16'd5 : 16'd100;
      t.pois[j] = 0;
    end
    y8 = ri_outpath::pwl_int8(t, 0, seg);
    if (y8 != 5 || seg != 1) ri_log::error($sformatf("pwl int8 y=0: %0d seg %0d", y8, seg));
    y8 = ri_outpath::pwl_int8(t, -20, seg);  // (-2560 + 128) >>> 8 = -10
    if (y8 != -10 || seg != 0) ri_log::error($sformatf("pwl int8 y=-20: %0d seg %0d", y8, seg));
    y8 = ri_outpath::pwl_int8(t, 127, seg);
    if (y8 != 127 || seg != 63) ri_log::error($sformatf("pwl int8 y=127: %0d seg %0d", y8, seg));
    y8 = ri_outpath::pwl_int8(t, -10, seg);  // bp == y counts
    if (seg != 1) ri_log::error($sformatf("pwl int8 y=-10: seg %0d", seg));
    // unordered breakpoints: the count still defines the segment
    t.bp[5] = 16'hFF80;  // -128 <= every y
    y8 = ri_outpath::pwl_int8(t, -20, seg);
    if (seg != 1) ri_log::error($sformatf("pwl int8 unordered: seg %0d", seg));
    // BF16 table: bp1 = +0, bp2..63 = 2.0; entry 0: 0 * y + 0; entry 1: y + 1;
    // entry 63: 2y - 1
    for (int j = 0; j < 64; j++) begin
      t.bp[j] = (j == 1) ? 16'h0000 : 16'h4000;
      t.slope[j] = (j == 0) ? 16'h0000 : (j == 1) ? 16'h3F80 : 16'h4000;
      t.off[j] = (j == 0) ? 16'h0000 : (j == 1) ? 16'h3F80 : 16'hBF80;
    end
    y16 = ri_outpath::pwl_bf16(t, 16'h8000, seg);  // -0 >= +0
    if (y16 != 16'h3F80 || seg != 1) ri_log::error($sformatf("pwl bf16 -0: %04h %0d", y16, seg));
    y16 = ri_outpath::pwl_bf16(t, 16'hBF80, seg);  // 0 * -1 = -0, -0 + +0 = +0
    if (y16 != 16'h0000 || seg != 0) ri_log::error($sformatf("pwl bf16 -1: %04h %0d", y16, seg));
    y16 = ri_outpath::pwl_bf16(t, 16'h4000, seg);
    if (y16 != 16'h4040 || seg != 63) ri_log::error($sformatf("pwl bf16 2: %04h %0d", y16, seg));
    y16 = ri_outpath::pwl_bf16(t, 16'h7FC0, seg);
    if (y16 != 16'h7FC0 || seg != -1) ri_log::error($sformatf("pwl bf16 NaN: %04h %0d", y16, seg));
    // BF16 ReLU and clipped ReLU (bounds -1, 1)
    if (ri_outpath::bf16_act(16'h8000, ACT_RELU, 0, 0, t, seg) != 16'h0000 ||
        ri_outpath::bf16_act(16'hBF80, ACT_RELU, 0, 0, t, seg) != 16'h0000 ||
        ri_outpath::bf16_act(16'hFFC0, ACT_RELU, 0, 0, t, seg) != 16'hFFC0 ||
        ri_outpath::bf16_act(16'h3F80, ACT_RELU, 0, 0, t, seg) != 16'h3F80 ||
        ri_outpath::bf16_act(16'hFF80, ACT_RELU, 0, 0, t, seg) != 16'h0000)
      ri_log::error("bf16 ReLU cases");
    if (ri_outpath::bf16_act(16'hC000, ACT_CLIP, 16'hBF80, 16'h3F80, t, seg) != 16'hBF80 ||
        ri_outpath::bf16_act(16'h4000, ACT_CLIP, 16'hBF80, 16'h3F80, t, seg) != 16'h3F80 ||
        ri_outpath::bf16_act(16'h8000, ACT_CLIP, 16'hBF80, 16'h3F80, t, seg) != 16'h8000 ||
        ri_outpath::bf16_act(16'h7FC0, ACT_CLIP, 16'hBF80, 16'h3F80, t, seg) != 16'h7FC0 ||
        ri_outpath::bf16_act(16'hFF80, ACT_CLIP, 16'hBF80, 16'h3F80, t, seg) != 16'hBF80 ||
        ri_outpath::bf16_act(16'h8000, ACT_CLIP, 16'h0000, 16'h3F80, t, seg) != 16'h8000 ||
        ri_outpath::bf16_act(16'h0000, ACT_CLIP, 16'h8000, 16'h8000, t, seg) != 16'h0000)
      ri_log::error("bf16 clipped ReLU cases");
    // subnormal bounds read as zero of their sign: [-sub, +sub] clips to -0 and +0
    if (ri_outpath::bf16_act(16'hBF80, ACT_CLIP, 16'h8001, 16'h007F, t, seg) != 16'h8000 ||
        ri_outpath::bf16_act(16'h3F80, ACT_CLIP, 16'h8001, 16'h007F, t, seg) != 16'h0000 ||
        ri_outpath::bf16_act(16'h8000, ACT_CLIP, 16'h0040, 16'h3F80, t, seg) != 16'h8000 ||
        ri_outpath::bf16_act(16'hBF80, ACT_CLIP, 16'h0040, 16'h3F80, t, seg) != 16'h0000)
      ri_log::error("bf16 clipped ReLU with subnormal bounds");
    // a subnormal breakpoint reads as zero: +0 lies in the segment of a breakpoint 0x0001
    begin
      ri_pwl_s ts = t;
      ts.bp[1] = 16'h0001;
      y16 = ri_outpath::pwl_bf16(ts, 16'h0000, seg);
      if (seg != 1) ri_log::error($sformatf("pwl bf16 subnormal breakpoint: segment %0d", seg));
      ts.bp[1] = 16'h0040;
      y16 = ri_outpath::pwl_bf16(ts, 16'h8000, seg);
      if (seg != 1) ri_log::error($sformatf("pwl bf16 subnormal breakpoint: segment %0d", seg));
    end
    // BF16 operands, INT8 output: f2i(fmul(fadd(acc, bias), scale))
    begin
      longint q[4];
      q[0] = ri_outpath::bf16_q(32'h40400000, 32'h3F000000, 32'h3F800000);  // 3.5 -> 4
      q[1] = ri_outpath::bf16_q(32'h40200000, 32'h00000000, 32'h3F800000);  // 2.5 -> 2
      q[2] = ri_outpath::bf16_q(32'h7FC00000, 32'h00000000, 32'h3F800000);  // NaN -> 0
      q[3] = ri_outpath::bf16_q(32'h7F800000, 32'h00000000, 32'hBF800000);  // -inf
      if (q[0] != 4 || q[1] != 2 || q[2] != 0 || q[3] != -64'sd2147483648)
        ri_log::error($sformatf("bf16 operand INT8 output cases: %0d %0d %0d %0d", q[0], q[1],
                                q[2], q[3]));
    end
    // residual: (10 - 2) * 3 = 24, >> 1 = 12; (-128 - 127) * -32768, no shift
    if (ri_outpath::residual_v(10, 2, 3, 1) != 12 ||
        ri_outpath::residual_v(-128, 127, 16'h8000, 0) != 8355840 ||
        ri_outpath::residual_v(-5, 0, 1, 1) != -2)
      ri_log::error("residual cases");
    // q saturated far out: -2^31 with a large residual still clamps to -128
    if (ri_outpath::int8_tail(-64'sd2147483648, 8355840, 0, 0, 0, ACT_NONE, t, seg) != -128 ||
        ri_outpath::int8_tail(100, 50, -20, 0, 0, ACT_NONE, t, seg) != 127 ||
        ri_outpath::int8_tail(-100, -50, 10, 0, 0, ACT_RELU, t, seg) != 10)
      ri_log::error("INT8 output tail cases");
    // BF16 output: f2bf(fmul(f, scale) + residual)
    if (ri_outpath::bf16_y(32'h3F800000, 32'h40000000, 1, 16'hBF80) != 16'h3F80 ||
        ri_outpath::bf16_y(32'h3F808000, 32'h3F800000, 0, 0) != 16'h3F80 ||
        ri_outpath::bf16_y(32'h7F000000, 32'h40000000, 1, 16'hFF80) != 16'h7FC0)
      ri_log::error("BF16 output cases");
  endtask

  // Checks the BF16 grouping of every segment against the rule: quads in stream order
  // (tile after tile, rows increasing), one or two per group, two only on the
  // Vision-inference array and only with different rows, and a group of one quad only
  // when the next quad has the same row or the segment ends.
  function automatic void check_bf16_groups(const ref ri_tile_s tiles[$], input int br,
                                            input int kc);
    int ks = CFG.WIN_CH / 8;
    bit pair = CFG.NUM_SLOTS >= 32;
    for (int b = 0; b < br; b++) begin
      for (int kc0 = 0; kc0 < kc; kc0 += ks) begin
        ri_tile_s seg[$];
        ri_quad_s grp[$][$];
        ri_quad_s flat[$];
        int       n_exp = 0;
        ri_slot_groups::segment(tiles, b, kc0, ks, seg);
        foreach (seg[t])
          for (int r = 0; r < 4; r++) if (((seg[t].pattern >> (12 - 4 * r)) & 15) != 0) n_exp++;
        ri_slot_groups::bf16_groups(seg, pair, grp);
        foreach (grp[g]) begin
          if (grp[g].size() < 1 || grp[g].size() > (pair ? 2 : 1))
            ri_log::error($sformatf("segment %0d/%0d: BF16 group of %0d quads", b, kc0,
                                    grp[g].size()));
          if (grp[g].size() == 2 && grp[g][0].row == grp[g][1].row)
            ri_log::error("a BF16 group holds two quads of one row");
          foreach (grp[g][q]) flat.push_back(grp[g][q]);
          if (pair && grp[g].size() == 1 && g + 1 < grp.size() &&
              grp[g + 1][0].row != grp[g][0].row)
            ri_log::error("a BF16 group closed with one quad before a quad of another row");
        end
        if (flat.size() != n_exp)
          ri_log::error($sformatf("segment %0d/%0d: %0d quads, %0d non-empty tile rows", b,
                                  kc0, flat.size(), n_exp));
        foreach (flat[i]) begin
          if (i > 0 && (flat[i].tile < flat[i - 1].tile ||
                        (flat[i].tile == flat[i - 1].tile && flat[i].row <= flat[i - 1].row)))
            ri_log::error("BF16 quads out of stream order");
          for (int c = 0; c < 4; c++)
            if (flat[i].present[c] !=
                seg[flat[i].tile].pattern[15 - (4 * flat[i].row + c)])
              ri_log::error("BF16 quad position does not match the tile pattern");
        end
      end
    end
  endfunction

  // Checks the grouping of every segment of a layer against the rule's definition.
  function automatic void check_groups(const ref ri_tile_s tiles[$], input int br, input int kc);
    int ks = CFG.WIN_CH / 4;
    for (int b = 0; b < br; b++) begin
      for (int kc0 = 0; kc0 < kc; kc0 += ks) begin
        ri_tile_s seg       [$];
        ri_slot_s grp       [$] [$];
        int       nsplit;
        int       n = 0;
        int       t_exp = 0;
        int       i_exp = 0;
        ri_slot_groups::segment(tiles, b, kc0, ks, seg);
        foreach (seg[t]) n += seg[t].count;
        ri_slot_groups::groups(seg, CFG.NUM_SLOTS, kc0, grp, nsplit);
        if (grp.size() != (n + CFG.NUM_SLOTS - 1) / CFG.NUM_SLOTS)
          ri_log::error($sformatf(
                        "segment %0d/%0d: %0d groups for %0d non-zeros", b, kc0, grp.size(), n));
        foreach (grp[g]) begin
          if (g != grp.size() - 1 && grp[g].size() != CFG.NUM_SLOTS)
            ri_log::error("a group other than the last of its segment is not full");
          foreach (grp[g][s]) begin
            // stream order: tile after tile, bitmap order inside a tile
            while (t_exp < seg.size() && i_exp >= seg[t_exp].count) begin
              t_exp++;
              i_exp = 0;
            end
            if (grp[g][s].tile != t_exp || grp[g][s].val != seg[t_exp].vals[i_exp] ||
                grp[g][s].wcol / 4 != seg[t_exp].col - kc0 || grp[g][s].wcol >= CFG.WIN_CH)
              ri_log::error($sformatf(
                            "segment %0d/%0d group %0d slot %0d out of stream order", b, kc0, g, s
                            ));
            i_exp++;
          end
        end
      end
    end
  endfunction

  // BF16 element-alignment checks (codes 0x60..0x69 in check order, with their words)
  // and the command-overlap hazard flag, on hand-made descriptors.
  // Codes and words of the command processor chapter's descriptor checks before the BF16
  // ones, each on a valid INT8 3x3 convolution (or a 2x2 max pool, or a DMA load) with one
  // field broken.
  function automatic void check_desc_codes();
    int nbad = 0;
    for (int i = 0; i < 12; i++) begin
      ri_layer l = new();
      int code;
      int word;
      l.mode = MODE_CONV;
      l.kh = 3;
      l.kw = 3;
      l.pad_top = 1;
      l.pad_left = 1;
      l.in_h = 4;
      l.in_w = 4;
      l.in_c = 8;
      l.out_h = 4;
      l.out_w = 4;
      l.out_c = 8;
      l.in_pix_pitch = 8;
      l.in_row_pitch = 32;
      l.out_pix_pitch = 8;
      l.out_row_pitch = 32;
      l.wt_base = 'h200;
      l.param_base = 'h400;
      l.out_base = 'h800;
      case (i)
        0: begin
          code = 'h02;  // a reserved bit of word 1 (below)
          word = 1;
        end
        1: begin
          l.opcode = OP_POOL;
          l.mode = POOL_MAX;
          l.pad_top = 0;
          l.pad_left = 0;
          l.kh = 2;
          l.kw = 2;
          l.stride = 2;
          l.out_h = 2;
          l.out_w = 2;
          l.ext_io = 1;
          code = 'h03;
          word = 1;
        end
        2: begin
          l.mode = 3;
          code = 'h20;
          word = 1;
        end
        3: begin
          l.kh = 0;
          code = 'h21;
          word = 1;
        end
        4: begin
          l.stride = 3;
          code = 'h23;
          word = 1;
        end
        5: begin
          l.dil = 9;
          code = 'h24;
          word = 1;
        end
        6: begin
          l.in_w = 0;
          code = 'h26;
          word = 3;
        end
        7: begin
          l.out_c = 0;
          code = 'h2A;
          word = 8;
        end
        8: begin
          l.mode = MODE_MATMUL;
          code = 'h2B;
          word = 1;
        end
        9: begin
          l.out_w = 3;
          code = 'h2E;
          word = 7;
        end
        10: begin
          l.in_pix_pitch = 7;
          code = 'h2F;
          word = 4;
        end
        default: begin
          l.in_buf = 1;  // a band field on a resident command: reserved, word 5
          code = 'h02;
          word = 5;
        end
      endcase
      if (l.check(l.to_bits() | ((i == 0) ? (DESC_BITS'(1) << 36) : '0), CFG.SPM_BYTES) ||
          l.dchk_code != code || l.dchk_word != word || l.chk_code != 0) begin
        ri_log::error($sformatf("descriptor case %0d: code %02h word %0d (chk_code %02h), %s",
                                i, l.dchk_code, l.dchk_word, l.chk_code,
                                $sformatf("expected %02h word %0d", code, word)));
        nbad++;
      end
    end
    begin
      ri_dma_op op = new();
      op.row_bytes = 64;
      op.rows = 0;
      if (op.check(op.to_bits(), CFG.SPM_BYTES) || op.chk_code != 'h11 || op.chk_word != 5)
        ri_log::error($sformatf("DMA rows 0: code %02h word %0d", op.chk_code, op.chk_word));
      op.rows = 1;
      op.spm_addr = CFG.SPM_BYTES - 32;
      if (op.check(op.to_bits(), CFG.SPM_BYTES) || op.chk_code != 'h13 || op.chk_word != 4)
        ri_log::error($sformatf("DMA extent: code %02h word %0d", op.chk_code, op.chk_word));
    end
    ri_log::info($sformatf("descriptor checks: 14 cases, %0d wrong", nbad));
  endfunction

  task automatic check_desc_rules();
    ri_layer l = new();
    ri_layer v;
    ri_sparse_mem mem = new();
    ri_err_map errs = new();
    ri_ref_model m2 = new(CFG, mem, errs);
    int codes[8] = '{'h60, 'h61, 'h62, 'h63, 'h65, 'h66, 'h67, 'h68};
    int words[8] = '{2, 4, 5, 10, 6, 8, 9, 14};
    l.mode = MODE_MATMUL;
    l.dtype = DT_BF16;
    l.out_fmt = 1;
    l.residual_en = 1;
    l.in_h = 2;
    l.in_w = 2;
    l.in_c = 8;
    l.out_h = 2;
    l.out_w = 2;
    l.out_c = 8;
    l.in_pix_pitch = 16;
    l.in_row_pitch = 32;
    l.out_pix_pitch = 16;
    l.out_row_pitch = 32;
    l.in_base = 'h100;
    l.wt_base = 'h200;
    l.param_base = 'h400;
    l.res_base = 'h600;
    l.out_base = 'h800;
    if (!l.check(l.to_bits(), CFG.SPM_BYTES)) ri_log::error("BF16 check: valid layer rejected");
    for (int i = 0; i < 8; i++) begin
      v = new();
      v.from_bits(l.to_bits());
      case (i)
        0: v.in_base++;
        1: v.in_pix_pitch++;
        2: v.in_row_pitch++;
        3: v.wt_base++;
        4: v.out_base++;
        5: v.out_pix_pitch++;
        6: v.out_row_pitch++;
        default: v.res_base++;
      endcase
      if (v.check(v.to_bits(), CFG.SPM_BYTES) || v.chk_code != codes[i] ||
          v.chk_word != words[i])
        ri_log::error($sformatf("BF16 check %02h: code %02h word %0d", codes[i], v.chk_code,
                                v.chk_word));
    end
    // INT8 operands and output: odd bases and pitches are not checked
    v = new();
    v.from_bits(l.to_bits());
    v.dtype = DT_INT8;
    v.out_fmt = 0;
    v.in_base++;
    v.out_row_pitch++;
    v.res_base++;
    if (!v.check(v.to_bits(), CFG.SPM_BYTES)) ri_log::error("BF16 check: INT8 layer rejected");
    // overlap: an independent follower is not flagged, a dependent one with wait_prev = 0 is
    m2.ovl_report = 0;
    v = new();
    v.from_bits(l.to_bits());
    v.in_base = 'h1000;
    v.out_base = 'h1800;
    v.residual_en = 0;
    v.wait_prev = 0;
    m2.ovl_step(l, 0);
    m2.ovl_step(v, 1);
    if (m2.n_ovl_err != 0) ri_log::error("overlap check: an independent command was flagged");
    v.in_base = l.out_base + 8;
    m2.ovl_prev = 0;
    m2.ovl_step(l, 2);
    m2.ovl_step(v, 3);
    if (m2.n_ovl_err != 1) ri_log::error("overlap check: a dependent command was not flagged");
    v.wait_prev = 1;
    m2.ovl_prev = 0;
    m2.ovl_step(l, 4);
    m2.ovl_step(v, 5);
    if (m2.n_ovl_err != 1) ri_log::error("overlap check: a waiting command was flagged");
  endtask

  `include "ri_tb_model_fp8.svh"

  task automatic run_model();
    ri_sparse_mem mem = new();
    ri_err_map    errs = new();
    ri_ref_model  m;
    ri_gen_layer  g = new();
    string        dump = "";
    string        dump8 = "";
    int           nfl = 40;
    int           nl = 24;
    int           nbl = 18;
    int           nql = 16;
    int           seed = 1;
    int           n_ok = 0;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LAYERS=%d", nl));
    void'($value$plusargs("BF_LAYERS=%d", nbl));
    void'($value$plusargs("Q_LAYERS=%d", nql));
    void'($value$plusargs("DUMP=%s", dump));
    void'($value$plusargs("DUMP8=%s", dump8));
    void'($value$plusargs("F8_LAYERS=%d", nfl));
    process::self().srandom(seed);
    void'($urandom(seed));
    m = new(CFG, mem, errs);
    m.set_ring(40'h80_0000_0000, 4, 40'h80_0001_0000);
    if (dump != "") begin
      m.fd_dump = $fopen(dump, "w");
      if (m.fd_dump == 0) ri_log::error({"cannot open ", dump});
      $fdisplay(m.fd_dump, "# generated by dv/tb/ri_tb_model.sv (config %s, seed %0d)", CFG_NAME,
                seed);
    end
    check_requant();
    check_fp();
    check_fp_random(300000);
    check_outpath();
    check_desc_rules();
    check_desc_codes();
    check_fmt_cases();
    check_smul();
    check_int4_desc();
    check_int4_fmt();
    check_fp8_desc();
    check_fp8_outpath();
    g.max_hw   = (CFG.NUM_LANES < 16) ? 6 : 9;
    g.max_c    = (CFG.NUM_LANES < 16) ? 24 : 72;
    g.max_m    = (CFG.NUM_LANES < 16) ? 12 : 24;
    g.max_macs = 150000;
    for (int i = 0; i < nl; i++) begin
      ri_layer                l;
      ri_wmat                 w;
      ri_wmat                 wd;
      byte unsigned           img                                                    [];
      byte unsigned           par                                                    [];
      ri_tile_s               tiles                                                  [$ ];
      ri_fmt_err_s            ferr;
      int                     tiles_n;
      int                     vb;
      int                     a;
      longint                 nnz;
      longint                 exp_nz;
      ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'(i % ri_gen_wmat::SP_NUM);
      g.fix_mode = i % 3;
      void'(g.draw(l));
      w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp);
      ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles_n, vb,
                       (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
      ri_gen_params::gen(l.out_c, l.kdim(), par);
      // place operands directly in the model's scratchpad
      a         = 0;
      l.in_base = a;
      a += (l.in_h * l.in_row_pitch + 63) / 64 * 64;
      l.wt_base = a;
      a += (img.size() + 63) / 64 * 64;
      l.param_base = a;
      a += (par.size() + 63) / 64 * 64;
      l.out_base = a;
      a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
      if (a > CFG.SPM_BYTES) begin
        ri_log::error("model test layer does not fit the scratchpad");
        continue;
      end
      for (int j = 0; j < a; j++) begin
        m.spm[j]     = 8'($urandom);
        m.spm_def[j] = 1;
      end
      foreach (img[j]) m.spm[l.wt_base+j] = img[j];
      foreach (par[j]) m.spm[l.param_base+j] = par[j];
      l.wt_tiles     = tiles_n;
      l.wt_val_bytes = vb;
      l.tag          = i;
      // round trip of the image
      ri_bbcsr::decode(m.spm, m.spm_pois, l.wt_base, l.br(), l.kc(), tiles_n, vb, tiles, ferr);
      if (ferr.fail)
        ri_log::error($sformatf("layer %0d: encoder image fails check %0d", i, ferr.check));
      wd  = new(l.out_c, l.kdim());
      nnz = 0;
      foreach (tiles[t]) begin
        nnz += tiles[t].count;
        for (int v = 0; v < tiles[t].count; v++) begin
          int e = ri_bbcsr::elem_of(tiles[t].pattern, v);
          if (4 * tiles[t].brow + e / 4 < l.out_c)
            wd.set(4 * tiles[t].brow + e / 4, 4 * tiles[t].col + e % 4, tiles[t].vals[v]);
        end
      end
      if (wd.w != w.w)
        ri_log::error($sformatf("layer %0d: BBCSR decode differs from the matrix", i));
      if (sp == ri_gen_wmat::SP_DENSE && l.mode != MODE_DEPTHWISE && nnz != 16 * l.br() * l.kc())
        ri_log::error($sformatf("layer %0d: dense image holds %0d values", i, nnz));
      check_groups(tiles, l.br(), l.kc());
      // run it as a command
      begin
        bit [DESC_BITS-1:0] d = l.to_bits();
        for (int j = 0; j < DESC_BYTES; j++)
        m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
      end
      m.doorbell((i + 1) & 16'hFFFF);
      exp_nz = longint'((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES) * nnz * CFG.NUM_LANES;
      if (m.exp_cpl[$].rec.status != CPL_OK)
        ri_log::error($sformatf(
                      "layer %0d: status %0d class %0d for a valid layer (%s)",
                      i,
                      m.exp_cpl[$].rec.status,
                      m.exp_cpl[$].rec.err_class,
                      l.sprint()
                      ));
      else if ({m.exp_cpl[$].rec.nz_macs_hi, m.exp_cpl[$].rec.nz_macs_lo} != exp_nz)
        ri_log::error($sformatf(
                      "layer %0d: nz_macs %0d expected %0d",
                      i,
                      {
                        m.exp_cpl[$].rec.nz_macs_hi, m.exp_cpl[$].rec.nz_macs_lo
                      },
                      exp_nz
                      ));
      else n_ok++;
      ri_log::info($sformatf(
                   "layer %0d %s: %s groups=%0d split=%0d",
                   i,
                   ri_gen_wmat::name(
                       sp
                   ),
                   l.sprint(),
                   m.st_groups,
                   m.st_split
                   ));
    end
    for (int i = 0; i < nbl; i++) if (run_bf16_layer(m, g, nl + i)) n_ok++;
    // INT4 layers: both activation types, every scale kind (each fourth one SC_SPECIAL
    // or SC_ZERO)
    for (int i = 0; i < nql; i++) begin
      ri_layer ql;
      if (run_int4_layer(m, g, nl + nbl + i, i % 2, ri_gen_params::scale_kind_e'((i / 2) % 4), ql))
        n_ok++;
    end
    run_feature_layers(m, nl + nbl + nql);
    run_int4_poison(m, DT_INT8);
    run_int4_poison(m, DT_BF16);
    for (int i = 0; i < 4; i++) if (!run_int4_band(m, i % 2, i % 4))
      ri_log::error($sformatf("INT4 band case %0d failed", i));
    ri_log::info($sformatf("INT4 layers: %0d outputs, %0d saturated, %0d zero", n_q, n_q_sat,
                           n_q_zero));
    if (m.st_int4_layers < nql + 4 || m.st_folds == 0)
      ri_log::error($sformatf("INT4: %0d layers run, %0d folds", m.st_int4_layers, m.st_folds));
    check_pool_cases(m, 0);
    // FP8 layers after every other layer, so the random draws of those stay as they were
    if (dump8 != "") begin
      m.fd_dump8 = $fopen(dump8, "w");
      if (m.fd_dump8 == 0) ri_log::error({"cannot open ", dump8});
      $fdisplay(m.fd_dump8, "# generated by dv/tb/ri_tb_model.sv (config %s, seed %0d)", CFG_NAME,
                seed);
    end
    run_fp8_layers(m, m.cons, nfl, n_ok);
    if (m.fd_dump8 != 0) $fclose(m.fd_dump8);
    if (dump8 != "" && m.n_dumped8 == 0) ri_log::error("no FP8 layer dumped for the cross-check");
    if (m.fd_dump != 0) $fclose(m.fd_dump);
    ri_log::info($sformatf("%0d layers run by the model, %0d dumped", n_ok, m.n_dumped));
    if (dump != "" && m.n_dumped == 0) ri_log::error("nothing dumped for the cross-check");
    ri_log::finish();
  endtask

  // Places the operands of a layer (image, parameters, BF16 or INT8 input) in the model's
  // scratchpad, runs the command through the ring and checks its record.
  function automatic bit run_cmd(ri_ref_model m, ri_layer l, int i, byte unsigned img[],
                                 byte unsigned par[], int special_pct);
    int a = 0;
    bit [DESC_BITS-1:0] d;
    l.in_base = a;
    a += (l.in_h * l.in_row_pitch + 63) / 64 * 64;
    l.wt_base = a;
    a += (img.size() + 63) / 64 * 64;
    l.param_base = a;
    a += (par.size() + 63) / 64 * 64;
    l.res_base = a;
    a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
    l.out_base = a;
    a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
    if (a > CFG.SPM_BYTES) begin
      ri_log::error("model test layer does not fit the scratchpad");
      return 0;
    end
    for (int j = 0; j < a; j += 2) begin
      bit [15:0] v = (l.dtype == DT_BF16 || l.out_fmt) ? ri_gen_wmat::bf_val(special_pct) :
          16'($urandom);
      m.spm[j] = v[7:0];
      m.spm[j+1] = v[15:8];
      m.spm_def[j] = 1;
      m.spm_def[j+1] = 1;
    end
    foreach (img[j]) m.spm[l.wt_base+j] = img[j];
    foreach (par[j]) m.spm[l.param_base+j] = par[j];
    l.tag = i;
    d = l.to_bits();
    for (int j = 0; j < DESC_BYTES; j++) m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
    m.doorbell((i + 1) & 16'hFFFF);
    if (m.exp_cpl[$].rec.status != CPL_OK) begin
      ri_log::error($sformatf("layer %0d: status %0d class %0d for a valid command (%s)", i,
                              m.exp_cpl[$].rec.status, m.exp_cpl[$].rec.err_class, l.sprint()));
      return 0;
    end
    return 1;
  endfunction

  // A random BF16 layer (BF16 output, no activation) for the ml-dtypes cross-check, with
  // the image round trip, the BF16 grouping rule and nz_macs.
  function automatic bit run_bf16_layer(ri_ref_model m, ri_gen_layer g, int i);
    ri_layer                l;
    ri_wmat                 w;
    byte unsigned           img[];
    byte unsigned           par[];
    ri_tile_s               tiles[$];
    ri_fmt_err_s            ferr;
    int                     tiles_n;
    int                     vb;
    longint                 nnz = 0;
    longint                 exp_nz;
    int                     special = (i % 3 == 2) ? 10 : 0;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'(i % ri_gen_wmat::SP_NUM);
    g.fix_mode = i % 3;
    g.dtype = DT_BF16;
    g.out_fmt = 1;
    g.fix_act = ACT_NONE;
    void'(g.draw(l));
    g.dtype = DT_INT8;
    g.out_fmt = 0;
    g.fix_act = -1;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp, 1,
                         special);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles_n, vb,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    ri_gen_params::gen_fp(l.out_c, DT_BF16, 1, 8.0 * $sqrt(real'(l.kdim())), par);
    l.wt_tiles = tiles_n;
    l.wt_val_bytes = vb;
    if (!run_cmd(m, l, i, img, par, special)) return 0;
    ri_bbcsr::decode(m.spm, m.spm_pois, l.wt_base, l.br(), l.kc(), tiles_n, vb, tiles, ferr, 1);
    if (ferr.fail) ri_log::error($sformatf("layer %0d: BF16 image fails check %0d", i, ferr.check));
    foreach (tiles[t]) begin
      nnz += tiles[t].count;
      for (int v = 0; v < tiles[t].count; v++) begin
        int e = ri_bbcsr::elem_of(tiles[t].pattern, v);
        int r = 4 * tiles[t].brow + e / 4;
        int k = 4 * tiles[t].col + e % 4;
        if (r < l.out_c && tiles[t].bvals[v] != w.get16(r, k))
          ri_log::error($sformatf("layer %0d: BF16 image value differs at %0d,%0d", i, r, k));
      end
    end
    if (sp != ri_gen_wmat::SP_DENSE && nnz != w.nonzeros())
      ri_log::error($sformatf("layer %0d: BF16 image holds %0d of %0d values", i, nnz,
                              w.nonzeros()));
    check_bf16_groups(tiles, l.br(), l.kc());
    exp_nz = longint'((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES) * nnz * CFG.NUM_LANES;
    if ({m.exp_cpl[$].rec.nz_macs_hi, m.exp_cpl[$].rec.nz_macs_lo} != exp_nz)
      ri_log::error($sformatf("layer %0d: BF16 nz_macs differ", i));
    ri_log::info($sformatf("layer %0d bf16 %s special %0d%%: %s groups=%0d pairs=%0d adj=%0d",
                           i, ri_gen_wmat::name(sp), special, l.sprint(), m.st_groups,
                           m.st_bf_pairs, m.st_bf_adj));
    return 1;
  endfunction

  // Hand-computed pool commands on a 2x2 plane of one channel: INT8 max (7), INT8 average
  // of 1, -5, 7, 3 with mult 2^28 / shift 30 (6/4 = 1.5 rounds to 2), BF16 max with a NaN
  // element (NaN), BF16 global average of 1, 2, 3, -0 with scale 0.25 (1.5), and INT8
  // average 3x3 stride 1 pad 1 (every window holds the four elements and five padding
  // zeros: 6 with the same reciprocal of 4 gives 2).
  // One format-check case: name and the expected check, block row, position, address.
  typedef struct {
    string name;
    int    check;
    int    brow;
    int    tpos;
    int    addr;
  } fcase_s;

  // Format checks of the weight stream decoder chapter on a dense INT8 image of three
  // block rows of four tiles (headers at 32, column indices at 80, values at 104): each
  // case corrupts one or two fields (or poisons one lane) and expects the chapter's check,
  // block row, tile position and item address.
  function automatic void check_fmt_cases();
    fcase_s       cs[$];
    ri_wmat       w = new(12, 16);
    byte unsigned img[];
    byte unsigned mem[];
    bit           pois[];
    int           tiles;
    int           vb;
    ri_tile_s     tl[$];
    ri_fmt_err_s  e;
    ri_bbcsr::encode(w, 1, img, tiles, vb);
    if (tiles != 12 || ri_bbcsr::hdr_off(3) != 32 || ri_bbcsr::col_off(3, 12) != 80) begin
      ri_log::error($sformatf("format cases: image layout %0d tiles", tiles));
      return;
    end
    cs = '{'{"popcount", FMT_POPCOUNT, 1, 1, 52}, '{"zero count", FMT_ZERO_COUNT, 1, 2, 56},
           '{"zero count with a pattern", FMT_POPCOUNT, 1, 3, 60},
           '{"column range", FMT_COL_RANGE, 1, 2, 92},
           '{"first column range before popcount", FMT_COL_RANGE, 1, 0, 88},
           '{"column order", FMT_COL_ORDER, 1, 2, 92},
           '{"pointer order", FMT_PTR_ORDER, 2, 0, 16},
           '{"pointer 0 bound", FMT_PTR_BOUND, 0, 0, 0},
           '{"pointer 3 bound", FMT_PTR_BOUND, 3, 0, 24},
           '{"value bytes of the last tile", FMT_VAL_BYTES, 1, 3, 60},
           '{"value bytes of an empty row", FMT_VAL_BYTES, 1, 0, 16},
           '{"poisoned pointer", FMT_POISON, 1, 0, 8},
           '{"poisoned header", FMT_POISON, 1, 0, 48},
           '{"poisoned column", FMT_POISON, 1, 0, 88}};
    foreach (cs[i]) begin
      mem = new[img.size() + 64];
      pois = new[img.size() + 64];
      foreach (mem[j]) mem[j] = (j < img.size()) ? img[j] : 0;
      foreach (pois[j]) pois[j] = 0;
      case (i)
        0: mem[52 + 2] = 15;  // tile 5 count
        1: {mem[56], mem[57], mem[58], mem[59]} = '0;  // tile 6 pattern and count
        2: {mem[60 + 2], mem[60 + 3]} = '0;  // tile 7 count
        3: mem[92] = 4;  // tile 6 column = kc
        4: begin
          mem[88] = 9;  // tile 4 column
          mem[48 + 2] = 3;  // and its count
        end
        5: mem[92] = 1;  // tile 6 column = tile 5's
        6: mem[16] = 3;  // pointer 2 tiles below pointer 1 (4)
        7: mem[0] = 13;  // pointer 0 tiles > 12
        8: mem[24 + 4] = 193;  // pointer 3 value offset > 192
        9: mem[16 + 4] = 127;  // pointer 2 value offset: row 1 holds 63 bytes
        10: mem[16] = 4;  // row 1 empty, its offsets 64 and 128
        11: for (int j = 8; j < 16; j++) pois[j] = 1;
        12: for (int j = 48; j < 56; j++) pois[j] = 1;
        13: for (int j = 88; j < 96; j++) pois[j] = 1;
        default: ;
      endcase
      ri_bbcsr::decode(mem, pois, 0, 3, 4, tiles, vb, tl, e);
      if (!e.fail || e.check != cs[i].check || e.brow != cs[i].brow || e.tpos != cs[i].tpos ||
          e.addr != cs[i].addr)
        ri_log::error($sformatf("format case %s: fail %0d check %0d row %0d pos %0d addr %0d, %s",
                                cs[i].name, e.fail, e.check, e.brow, e.tpos, e.addr,
                                $sformatf("expected check %0d row %0d pos %0d addr %0d",
                                          cs[i].check, cs[i].brow, cs[i].tpos, cs[i].addr)));
    end
    ri_log::info($sformatf("format checks: %0d corrupted images decoded", cs.size()));
  endfunction

  function automatic void check_pool_cases(ri_ref_model m, int i0);
    int cases[5][4] = '{'{POOL_MAX, 0, 2, 16'h07}, '{POOL_AVG, 0, 2, 16'h02},
                        '{POOL_MAX, 1, 2, 16'h7FC0}, '{POOL_GAVG, 1, 1, 16'h3FC0},
                        '{POOL_AVG, 0, 3, 16'h02}};
    for (int n = 0; n < 5; n++) begin
      ri_layer l = new();
      bit [DESC_BITS-1:0] d;
      int i = m.cons;
      bit [15:0] x[4];
      l.opcode = OP_POOL;
      l.mode = cases[n][0];
      l.dtype = cases[n][1];
      l.out_fmt = cases[n][1];
      l.kh = (l.mode == POOL_GAVG) ? 1 : cases[n][2];
      l.kw = l.kh;
      l.stride = (cases[n][2] == 3 || l.mode == POOL_GAVG) ? 1 : 2;
      l.pad_top = (cases[n][2] == 3) ? 1 : 0;
      l.pad_left = l.pad_top;
      l.pad_value = 0;
      l.in_h = 2;
      l.in_w = 2;
      l.in_c = 1;
      l.out_c = 1;
      l.out_h = (cases[n][2] == 3) ? 2 : 1;
      l.out_w = l.out_h;
      l.in_pix_pitch = 8;
      l.in_row_pitch = 16;
      l.out_pix_pitch = 8;
      l.out_row_pitch = 16;
      l.in_base = 0;
      l.param_base = 64;
      l.out_base = 128;
      l.tag = i;
      if (l.dtype == DT_INT8) x = '{16'h01, 16'hFB, 16'h07, 16'h03};
      else if (l.mode == POOL_MAX) x = '{16'h3F80, 16'h7FC0, 16'h4000, 16'hFF80};
      else x = '{16'h3F80, 16'h4000, 16'h4040, 16'h8000};
      for (int j = 0; j < 256; j++) begin
        m.spm[j] = 0;
        m.spm_def[j] = 1;
        m.spm_pois[j] = 0;
      end
      for (int j = 0; j < 4; j++) begin
        m.spm[(j / 2) * 16 + (j % 2) * 8] = x[j][7:0];
        m.spm[(j / 2) * 16 + (j % 2) * 8 + 1] = x[j][15:8];
      end
      // INT8: bias 0, mult 2^28, shift 30; BF16: bias 0, scale 0.25 (max: 1.0)
      if (l.dtype == DT_INT8) begin
        m.spm[64 + 7] = 8'h10;
        m.spm[64 + 8] = 30;
      end else begin
        bit [31:0] sc = (l.mode == POOL_MAX) ? 32'h3F800000 : 32'h3E800000;
        for (int b = 0; b < 4; b++) m.spm[64 + 4 + b] = sc[8*b +: 8];
      end
      d = l.to_bits();
      for (int j = 0; j < DESC_BYTES; j++)
        m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
      m.doorbell((i + 1) & 16'hFFFF);
      if (m.exp_cpl[$].rec.status != CPL_OK) ri_log::error($sformatf("pool case %0d status", n));
      begin
        bit [15:0] y = {(l.out_fmt ? m.spm[129] : 8'h00), m.spm[128]};
        if (y != 16'(cases[n][3]))
          ri_log::error($sformatf("pool case %0d: output %04h expected %04h", n, y, cases[n][3]));
        if (n == 4 && m.spm[128 + 16 + 8] != 8'h02)
          ri_log::error($sformatf("pool case 4 pixel (1,1): %02h", m.spm[128 + 24]));
      end
    end
  endfunction

  // Every other feature once through the model (no dump): INT8 and BF16 outputs of both
  // operand types with each activation and the residual, and the pool commands; each
  // must complete OK.
  task automatic run_feature_layers(ri_ref_model m, int i0);
    ri_gen_layer g = new();
    int          i = i0;
    g.max_hw = 5;
    g.max_c = 12;
    g.max_m = 8;
    for (int dt = 0; dt < 2; dt++)
      for (int of = 0; of < 2; of++)
        for (int act = 0; act < 4; act++) begin
          ri_layer      l;
          ri_wmat       w;
          byte unsigned img[];
          byte unsigned par[];
          byte unsigned tbl[];
          int           tn;
          int           vb;
          g.dtype = dt;
          g.out_fmt = of;
          g.fix_act = act;
          g.residual = (act % 2);
          g.fix_mode = -1;
          void'(g.draw(l));
          w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE,
                               ri_gen_wmat::SP_RAND50, dt, 0);
          ri_bbcsr::encode(w, 0, img, tn, vb, 0);
          if (dt == 0 && of == 0) begin
            ri_gen_params::gen(l.out_c, l.kdim(), par);
            ri_gen_params::gen_residual(par, l.out_c);
          end else ri_gen_params::gen_fp(l.out_c, dt, of, 8.0 * $sqrt(real'(l.kdim())), par);
          if (of == 0 && !(dt == 0)) ri_gen_params::gen_residual(par, l.out_c);
          if (act == ACT_PWL) begin
            ri_gen_params::gen_pwl(ri_gen_params::pwl_kind_e'(i % 4), of, tbl);
            par = {par, tbl};
          end
          l.wt_tiles = tn;
          l.wt_val_bytes = vb;
          if (run_cmd(m, l, i, img, par, 0))
            ri_log::info($sformatf("feature %0d: %s segments used %0d", i, l.sprint(),
                                   m.st_seg_hits.num()));
          i++;
        end
    for (int dt = 0; dt < 2; dt++)
      for (int kind = 0; kind < 3; kind++) begin
        ri_layer      l;
        byte unsigned img[];
        byte unsigned par[];
        g.fix_act = -1;
        l = g.make_pool(kind, 2 + kind % 2, 2, 1, dt);
        if (dt == 0) ri_gen_params::gen(l.out_c, 9, par);
        else ri_gen_params::gen_fp(l.out_c, 1, 1, 4.0, par);
        img = new[0];
        if (run_cmd(m, l, i, img, par, 0))
          ri_log::info($sformatf("feature %0d: %s", i, l.sprint()));
        i++;
      end
  endtask

  // ---------------------------------------------------------------- INT4 weights
  // smul (numerics chapter, INT4 weights) on hand-computed cases: INT32 partials (W4A8)
  // and binary32 partials (W4A16); then random partials against the C reference: an
  // INT32 partial below 2^24 is exact in binary32, so smul_i(P, s) = fmul(i2f(P), s).
  task automatic check_smul();
    int ci[14][3] = '{
        '{3, 'h3F80, 'h40400000},  // 3 * 1
        '{0, 'hBF80, 'h80000000},  // +0 * -1: zero of the sign of s
        '{0, 'h3F80, 'h00000000},
        '{0, 'h7F80, 'h7FC00000},  // 0 * inf
        '{-5, 'h7F80, 'hFF800000},  // inf of the product's sign
        '{7, 'h7FC1, 'h7FC00000},  // NaN scale
        '{5, 'h0001, 'h00000000},  // subnormal scale flushed
        '{-5, 'h0001, 'h80000000},
        '{'h7FFFFFFF, 'h3F80, 'h4F000000},  // 2^31 - 1 rounds to 2^31
        '{'h01000001, 'h3F80, 'h4B800000},  // 2^24 + 1: tie to even
        '{'h01000001, 'h3FC0, 'h4BC00001},  // (2^24 + 1) * 1.5 rounds up, one rounding
        '{'h40000000, 'h7F00, 'h7F800000},  // 2^30 * 2^127 overflows
        '{1, 'h0080, 'h00800000},  // 2^-126 stays
        '{'h80000000, 'hBF80, 'h4F000000}  // -2^31 * -1
    };
    bit [31:0] cf[6][3] = '{
        '{32'h7F800000, 32'h0000, 32'h7FC00000},  // inf * 0
        '{32'h7F800000, 32'hBF80, 32'hFF800000},
        '{32'h00000001, 32'h3F80, 32'h00000000},  // subnormal partial flushed
        '{32'h3F000000, 32'h0080, 32'h00000000},  // 2^-127 flushed
        '{32'h3FFFFFFF, 32'h3FC0, 32'h403FFFFF},  // 3 - 3*2^-24 rounds once
        '{32'hFFC00000, 32'h3F80, 32'h7FC00000}  // NaN partial: canonical NaN
    };
    int bad = 0;
    foreach (ci[i]) begin
      bit [31:0] got = ri_fp::smul_i(ci[i][0], 16'(ci[i][1]));
      if (got != 32'(ci[i][2]))
        ri_log::error($sformatf("smul INT32 case %0d (%08h x %04h): got %08h expected %08h", i,
                                ci[i][0], ci[i][1], got, ci[i][2]));
    end
    foreach (cf[i]) begin
      bit [31:0] got = ri_fp::smul_f(cf[i][0], cf[i][1][15:0]);
      if (got != cf[i][2])
        ri_log::error($sformatf("smul binary32 case %0d (%08h x %04h): got %08h expected %08h",
                                i, cf[i][0], cf[i][1], got, cf[i][2]));
    end
    for (int i = 0; i < 100000; i++) begin
      bit [31:0] a = fp_rnd();
      bit [15:0] sc = fp_rnd() >> 16;
      int p = int'($urandom) >>> $urandom_range(31, 8);
      bit [31:0] g0 = ri_fp::smul_f(a, sc);
      bit [31:0] e0 = ri_ref_fmul(a, {sc, 16'h0});
      bit [31:0] g1 = ri_fp::smul_i(p, sc);
      bit [31:0] e1 = ri_ref_fmul(ri_ref_i2f(p), {sc, 16'h0});
      // an INT32 zero is +0, so its product's sign is the scale's (the C fmul agrees)
      if ((g0 != e0 || g1 != e1) && ++bad <= 10)
        ri_log::error($sformatf("smul random a=%08h p=%0d s=%04h: model %08h %08h C %08h %08h",
                                a, p, sc, g0, g1, e0, e1));
    end
    // the exact BF16 value of every INT4 weight
    for (int v = -8; v < 8; v++)
      if (ri_fp::to_real(ri_fp::bf2f(ri_fp::bf_of_int(v))) != real'(v) ||
          (v == 0 && ri_fp::bf_of_int(v) != 16'h0000))
        ri_log::error($sformatf("bf_of_int(%0d) = %04h", v, ri_fp::bf_of_int(v)));
    ri_log::info($sformatf("smul: %0d + %0d cases, 100000 random pairs, %0d differ", 14, 6, bad));
  endtask

  // A valid INT4 layer for the descriptor cases: 3x3 convolution, 4x4x40 -> 4x4x8, K = 9*40
  // = 360, G = 64 (NG = 6), scale table at 0x4000 with pitch 48.
  function automatic ri_layer int4_desc_layer();
    ri_layer l = new();
    l.mode = MODE_CONV;
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.in_h = 4;
    l.in_w = 4;
    l.in_c = 40;
    l.out_h = 4;
    l.out_w = 4;
    l.out_c = 8;
    l.in_pix_pitch = 40;
    l.in_row_pitch = 160;
    l.out_pix_pitch = 8;
    l.out_row_pitch = 32;
    l.in_base = 'h0;
    l.wt_base = 'h1000;
    l.param_base = 'h2000;
    l.out_base = 'h3000;
    l.wt_int4 = 1;
    l.wt_gsel = 1;
    l.scale_base = 'h40;
    l.scale_pitch = 48;
    return l;
  endfunction

  // INT4 descriptor checks (formats chapter, Descriptors; codes 0x70..0x73 and 0x5C) and
  // reserved-field rules: each case breaks one field of the valid layer above.
  function automatic void check_int4_desc();
    int nbad = 0;
    ri_layer l = int4_desc_layer();
    if (!l.check(l.to_bits(), CFG.SPM_BYTES) || l.ngroups() != 6 || l.gsize() != 64)
      ri_log::error($sformatf("INT4 descriptor: valid layer rejected (code %02h) or NG %0d",
                              l.dchk_code, l.ngroups()));
    for (int i = 0; i < 14; i++) begin
      ri_layer v = int4_desc_layer();
      int code;
      int word;
      case (i)
        0: begin
          v.wt_gsel = 4;
          code = 'h70;
          word = 1;
        end
        1: begin
          v.scale_pitch = 52;
          code = 'h71;
          word = 14;
        end
        2: begin
          v.scale_pitch = 40;  // 8*NG - 8
          code = 'h72;
          word = 14;
        end
        3: begin
          v.wt_gsel = 0;  // G = 32: NG = 12 needs 96 bytes
          code = 'h72;
          word = 14;
        end
        4: begin
          // end = S + (BR-1)*256 + 48 = size + 48
          v.scale_base = CFG.SPM_BYTES / 256 - 1;
          v.scale_pitch = 256;
          code = 'h73;
          word = 13;
        end
        5: begin
          v.wt_gsel = 4;  // with a BF16 alignment error: 0x60 first
          v.dtype = DT_BF16;
          v.in_pix_pitch = 80;
          v.in_row_pitch = 320;
          v.in_base = 1;
          code = 'h60;
          word = 2;
        end
        6: begin
          v.wt_int4 = 0;  // wt_gsel reserved without wt_int4
          code = 'h02;
          word = 1;
        end
        7: begin
          v.wt_int4 = 0;
          v.wt_gsel = 0;  // scale_base reserved
          code = 'h02;
          word = 13;
        end
        8: begin
          v.wt_int4 = 0;
          v.wt_gsel = 0;
          v.scale_base = 0;  // scale_pitch reserved
          code = 'h02;
          word = 14;
        end
        9: begin
          // wt_int4 in a pool command: reserved
          v.opcode = OP_POOL;
          v.mode = POOL_MAX;
          v.in_c = 8;
          v.in_pix_pitch = 8;
          v.in_row_pitch = 32;
          v.wt_gsel = 0;
          v.scale_base = 0;
          v.scale_pitch = 0;
          code = 'h02;
          word = 1;
        end
        10: begin
          v.wt_gsel = 3;  // G = 256: NG = 2, pitch 16 is enough
          v.scale_pitch = 16;
          code = 0;
          word = 0;
        end
        11: begin
          v.scale_pitch = 0;  // 0 is a multiple of 8, below 8*NG
          code = 'h72;
          word = 14;
        end
        12: begin
          v.scale_base = CFG.SPM_BYTES / 256 - 1;  // end S + 208 + 48 = the scratchpad size
          v.scale_pitch = 208;
          code = 0;
          word = 0;
        end
        default: begin
          v.mode = MODE_DEPTHWISE;  // K = 9*40 for a depthwise layer too
          v.out_c = 40;
          v.out_pix_pitch = 40;
          v.out_row_pitch = 160;
          v.scale_pitch = 48;  // BR = 10: end 0x4000 + 9*48 + 48
          code = 0;
          word = 0;
        end
      endcase
      if (v.check(v.to_bits(), CFG.SPM_BYTES) != (code == 0) || v.dchk_code != code ||
          v.dchk_word != word) begin
        ri_log::error($sformatf("INT4 descriptor case %0d: code %02h word %0d, %s", i,
                                v.dchk_code, v.dchk_word,
                                $sformatf("expected %02h word %0d", code, word)));
        nbad++;
      end
    end
    // band streaming: a buffer over the scale table is 0x5C, after the residual's 0x5B
    for (int i = 0; i < 3; i++) begin
      ri_layer v = int4_desc_layer();
      int code = (i == 0) ? 0 : (i == 1) ? 'h5C : 'h5B;
      v.mode = MODE_MATMUL;
      v.kh = 1;
      v.kw = 1;
      v.pad_top = 0;
      v.pad_left = 0;
      v.in_c = 64;
      v.in_pix_pitch = 64;
      v.in_row_pitch = 256;
      v.wt_gsel = 0;  // NG = 2
      v.scale_pitch = 16;
      v.ext_io = 1;
      v.ext_in = 40'h10_0000_0000;
      v.ext_out = 40'h11_0000_0000;
      v.band_rows = 1;
      v.in_buf = 'h50;
      v.in_buf_size = 1;
      v.out_buf = 'h60;
      v.out_buf_size = 1;
      v.out_row_pitch = 32;
      if (i >= 1) v.out_buf = 'h40;  // over the table at 0x4000
      if (i == 2) begin
        v.residual_en = 1;
        v.res_base = 'h4000;
      end
      if (v.check(v.to_bits(), CFG.SPM_BYTES) != (code == 0) || v.dchk_code != code ||
          v.dchk_word != ((code == 'h5C) ? 13 : (code == 'h5B) ? 14 : 0)) begin
        ri_log::error($sformatf("INT4 band case %0d: code %02h word %0d, expected %02h", i,
                                v.dchk_code, v.dchk_word, code));
        nbad++;
      end
    end
    ri_log::info($sformatf("INT4 descriptor checks: 17 cases, %0d wrong", nbad));
  endfunction

  // INT4 image: tiles of 3, 16 and 1 non-zeros take 2, 8 and 1 value bytes, values
  // round-trip through the nibble packing (low nibble first, padding nibble ignored),
  // and VAL_BYTES compares the sum of ceil(count/2) with the offset difference.
  function automatic void check_int4_fmt();
    ri_wmat       w = new(4, 12, 0, 1);
    byte unsigned img[];
    byte unsigned mem[];
    bit           pois[];
    int           tiles;
    int           vb;
    ri_tile_s     tl[$];
    ri_fmt_err_s  e;
    w.set(0, 0, -8);
    w.set(1, 2, 7);
    w.set(3, 3, -1);
    for (int r = 0; r < 4; r++) for (int c = 4; c < 8; c++) w.set(r, c, byte'((r * 4 + c) % 7 + 1));
    w.set_zero_stored(2, 6);  // a stored zero nibble
    w.set(2, 9, 3);
    ri_bbcsr::encode(w, 0, img, tiles, vb);
    if (tiles != 3 || vb != 11)
      ri_log::error($sformatf("INT4 image: %0d tiles %0d value bytes, expected 3 and 11", tiles,
                              vb));
    // value array at val_off(1, 3) = 16 + 12 + 6 = 34 rounded to 36
    if (img[36] != 8'h78 || img[37] != 8'h0F || img[46] != 8'h03)
      ri_log::error($sformatf("INT4 packing: %02h %02h .. %02h", img[36], img[37], img[46]));
    mem = new[img.size() + 64];
    pois = new[img.size() + 64];
    foreach (mem[j]) mem[j] = (j < img.size()) ? img[j] : 0;
    foreach (pois[j]) pois[j] = 0;
    mem[37][7:4] = 4'h5;  // the padding nibble of the first tile is ignored
    ri_bbcsr::decode(mem, pois, 0, 1, 3, tiles, vb, tl, e, 0, 1);
    if (e.fail || tl.size() != 3 || tl[0].vals[0] != -8 || tl[0].vals[1] != 7 ||
        tl[0].vals[2] != -1 || tl[1].val_off != 2 || tl[2].val_off != 10 ||
        tl[1].vals[10] != 0 || tl[2].vals[0] != 3 || tl[0].bvals[0] != 16'hC100)
      ri_log::error($sformatf("INT4 decode: fail %0d check %0d tiles %0d", e.fail, e.check,
                              tl.size()));
    for (int i = 0; i < 16; i++) begin
      int ex = (i == 10) ? 0 : ((i / 4) * 4 + 4 + i % 4) % 7 + 1;
      if (tl[1].vals[i] != ex)
        ri_log::error($sformatf("INT4 decode: tile 1 value %0d = %0d, expected %0d", i,
                                tl[1].vals[i], ex));
    end
    // pointer 1 value offset 12 (one byte too many): VAL_BYTES at the last tile's header
    mem[8 + 4] = 12;
    ri_bbcsr::decode(mem, pois, 0, 1, 3, tiles, 12, tl, e, 0, 1);
    if (!e.fail || e.check != FMT_VAL_BYTES || e.brow != 0 || e.tpos != 2 || e.addr != 16 + 8)
      ri_log::error($sformatf("INT4 VAL_BYTES: fail %0d check %0d row %0d pos %0d addr %0d",
                              e.fail, e.check, e.brow, e.tpos, e.addr));
    ri_log::info("INT4 image: packing, decode and VAL_BYTES cases run");
  endfunction

  // Places the operands of an INT4 layer (as run_cmd, plus the scale table sct on a 256-byte
  // boundary), runs the command and checks its record; end returns the first free byte.
  function automatic bit run_cmd4(ri_ref_model m, ri_layer l, int i, byte unsigned img[],
                                  byte unsigned par[], byte unsigned sct[], int special_pct,
                                  output int end_a, input int pois_b0 = -1,
                                  input int pois_b1 = -1);
    int a = 0;
    bit [DESC_BITS-1:0] d;
    end_a = 0;
    l.in_base = a;
    a += (l.in_h * l.in_row_pitch + 63) / 64 * 64;
    l.wt_base = a;
    a += (img.size() + 63) / 64 * 64;
    l.param_base = a;
    a += (par.size() + 63) / 64 * 64;
    l.out_base = a;
    a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
    a = (a + 255) / 256 * 256;
    l.scale_base = a / 256;
    a += (sct.size() + 63) / 64 * 64;
    if (a > CFG.SPM_BYTES) begin
      ri_log::error("model test layer does not fit the scratchpad");
      return 0;
    end
    for (int j = 0; j < a; j += 2) begin
      bit [15:0] v = (l.dtype == DT_BF16) ? ri_gen_wmat::bf_val(special_pct) : 16'($urandom);
      m.spm[j] = v[7:0];
      m.spm[j+1] = v[15:8];
      m.spm_def[j] = 1;
      m.spm_def[j+1] = 1;
      m.spm_pois[j] = 0;
      m.spm_pois[j+1] = 0;
    end
    foreach (img[j]) m.spm[l.wt_base+j] = img[j];
    foreach (par[j]) m.spm[l.param_base+j] = par[j];
    foreach (sct[j]) m.spm[256*l.scale_base+j] = sct[j];
    // poisoned scale records: every group of block rows pois_b0 and pois_b1
    for (int g = 0; g < l.ngroups(); g++)
      for (int j = 0; j < 8; j++) begin
        if (pois_b0 >= 0) m.spm_pois[l.scale_rec(pois_b0, g) + j] = 1;
        if (pois_b1 >= 0) m.spm_pois[l.scale_rec(pois_b1, g) + j] = 1;
      end
    l.tag = i;
    d = l.to_bits();
    for (int j = 0; j < DESC_BYTES; j++) m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
    m.doorbell((i + 1) & 16'hFFFF);
    end_a = a;
    if (pois_b0 >= 0 || pois_b1 >= 0) return 1;
    if (m.exp_cpl[$].rec.status != CPL_OK) begin
      ri_log::error($sformatf("layer %0d: status %0d class %0d code %04h for a valid command (%s)",
                              i, m.exp_cpl[$].rec.status, m.exp_cpl[$].rec.err_class,
                              m.exp_cpl[$].rec.err_info[15:0], l.sprint()));
      return 0;
    end
    return 1;
  endfunction

  // Typical INT4 sum magnitude, as ri_test_base::feat_mag gives it.
  function automatic real int4_mag(ri_layer l);
    real n = (l.mode == MODE_DEPTHWISE) ? l.kh * l.kw : l.kh * l.kw * l.in_c / 2.0 + 1;
    return ((l.dtype == DT_BF16) ? 30.0 : 300.0) * $sqrt(n);
  endfunction

  // outputs of the INT4 layers before residual, zero point and activation: all,
  // saturated, zero
  longint n_q;
  longint n_q_sat;
  longint n_q_zero;

  // A random INT4 layer (W4A8 with dt 0, W4A16 with dt 1), scale kind sk, dumped for the
  // numpy cross-check, with the image round trip, the value byte count ceil(count/2) per
  // tile computed from the matrix, and nz_macs (valid slots x lanes).
  function automatic bit run_int4_layer(ri_ref_model m, ri_gen_layer g, int i, int dt,
                                        ri_gen_params::scale_kind_e sk, output ri_layer lo);
    ri_layer                l;
    ri_wmat                 w;
    byte unsigned           img[];
    byte unsigned           par[];
    byte unsigned           sct[];
    ri_tile_s               tiles[$];
    ri_fmt_err_s            ferr;
    int                     tiles_n;
    int                     vb;
    int                     vb_exp = 0;
    int                     end_a;
    longint                 nnz = 0;
    longint                 exp_nz;
    int                     special = (sk == ri_gen_params::SC_SPECIAL) ? 5 : 0;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'(i % ri_gen_wmat::SP_NUM);
    g.fix_mode = i % 3;
    g.dtype = dt;
    g.out_fmt = $urandom_range(1);
    g.fix_act = -1;
    g.wt_int4 = 1;
    g.fix_gsel = -1;
    void'(g.draw(l));
    g.dtype = DT_INT8;
    g.out_fmt = 0;
    g.wt_int4 = 0;
    lo = l;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp, 0,
                         0, 1);
    // now and then a stored zero nibble
    if (i % 4 == 1) for (int r = 0; r < l.out_c; r++) w.set_zero_stored(r, r % l.in_c);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles_n, vb,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    // value bytes from the matrix: ceil(count/2) per stored tile
    for (int b = 0; b < l.br(); b++)
      for (int c = 0; c < l.kc(); c++) begin
        int n = 0;
        for (int e = 0; e < 16; e++)
          if ((sp == ri_gen_wmat::SP_DENSE && !(l.mode == MODE_DEPTHWISE)) ||
              (sp == ri_gen_wmat::SP_DENSE && 4 * b + e / 4 < l.out_c &&
               (4 * c + e % 4) % l.cp() == 4 * b + e / 4) ||
              w.nz(4 * b + e / 4, 4 * c + e % 4)) n++;
        vb_exp += (n + 1) / 2;
      end
    if (vb != vb_exp)
      ri_log::error($sformatf("layer %0d: INT4 value bytes %0d, expected %0d", i, vb, vb_exp));
    // the magnitudes of ri_test_base::feat_mag for INT4 layers
    ri_gen_params::gen_fp(l.out_c, DT_BF16, l.out_fmt, int4_mag(l), par);
    ri_gen_params::gen_scales(l, sk, 8 * $urandom_range(3), sct);
    l.wt_tiles = tiles_n;
    l.wt_val_bytes = vb;
    if (!run_cmd4(m, l, i, img, par, sct, special, end_a)) return 0;
    // normal scales with the generated parameters: the outputs before residual, zero
    // point and activation are neither all saturated nor all zero
    if ((sk == ri_gen_params::SC_NORMAL || sk == ri_gen_params::SC_NEG) && m.st_q_n >= 16 &&
        (m.st_q_sat == m.st_q_n || m.st_q_zero == m.st_q_n))
      ri_log::error($sformatf("layer %0d: INT4 outputs %0d, saturated %0d, zero %0d (%s)", i,
                              m.st_q_n, m.st_q_sat, m.st_q_zero, l.sprint()));
    n_q += m.st_q_n;
    n_q_sat += m.st_q_sat;
    n_q_zero += m.st_q_zero;
    ri_bbcsr::decode(m.spm, m.spm_pois, l.wt_base, l.br(), l.kc(), tiles_n, vb, tiles, ferr,
                     dt, 1);
    if (ferr.fail) ri_log::error($sformatf("layer %0d: INT4 image fails check %0d", i, ferr.check));
    foreach (tiles[t]) begin
      nnz += tiles[t].count;
      for (int v = 0; v < tiles[t].count; v++) begin
        int e = ri_bbcsr::elem_of(tiles[t].pattern, v);
        int r = 4 * tiles[t].brow + e / 4;
        int k = 4 * tiles[t].col + e % 4;
        if (r < l.out_c && (tiles[t].vals[v] != w.get(r, k) ||
                            tiles[t].bvals[v] != ri_fp::bf_of_int(w.get(r, k))))
          ri_log::error($sformatf("layer %0d: INT4 image value differs at %0d,%0d", i, r, k));
      end
    end
    if (sp != ri_gen_wmat::SP_DENSE && nnz != w.nonzeros())
      ri_log::error($sformatf("layer %0d: INT4 image holds %0d of %0d values", i, nnz,
                              w.nonzeros()));
    exp_nz = longint'((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES) * nnz * CFG.NUM_LANES;
    if ({m.exp_cpl[$].rec.nz_macs_hi, m.exp_cpl[$].rec.nz_macs_lo} != exp_nz)
      ri_log::error($sformatf("layer %0d: INT4 nz_macs differ", i));
    ri_log::info($sformatf("layer %0d int4 %s %s scales %s: %s groups=%0d out %0d sat %0d zero %0d",
                           i, dt ? "w4a16" : "w4a8", ri_gen_wmat::name(sp),
                           ri_gen_params::scale_name(sk), l.sprint(), m.st_groups, m.st_q_n,
                           m.st_q_sat, m.st_q_zero));
    return 1;
  endfunction

  // INT4 scale-record poison: a matrix multiply whose block row 1 stores no weight, the
  // records of block rows 0 and 1 poisoned. Channels 0..3 with a stored weight (W4A8:
  // all four, block row 0 has one) fold poisoned records, so all their outputs are
  // poisoned; the records of block row 1 belong to partials that are never present, so
  // channels 4..7 stay clean, as do channels 8.. (numerics chapter, INT4 weights: Poison).
  function automatic void run_int4_poison(ri_ref_model m, int dt);
    ri_gen_layer  g = new();
    ri_layer      l;
    ri_wmat       w;
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned sct[];
    int           tn;
    int           vb;
    int           end_a;
    int           nbad = 0;
    int           npois = 0;
    int           nclean = 0;
    bit           exp_l[longint];
    g.max_hw = 4;
    g.max_c = 40;
    g.fix_mode = MODE_MATMUL;
    g.dtype = dt;
    g.out_fmt = 1;
    g.wt_int4 = 1;
    g.fix_act = ACT_NONE;
    g.max_m = 16;
    do void'(g.draw(l)); while (l.out_c < 12);
    // BF16 outputs, pixels on 64-bit lanes: channels 4c .. 4c+3 fill one lane of their own
    l.out_pix_pitch = (2 * l.out_c + 7) / 8 * 8;
    l.out_row_pitch = l.out_pix_pitch * l.out_w;
    w = ri_gen_wmat::gen(l.out_c, 1, l.cp(), l.in_c, 0, ri_gen_wmat::SP_RAND50, 0, 0, 1);
    for (int r = 4; r < 8; r++) for (int k = 0; k < l.kdim(); k++) w.set(r, k, 0);
    w.set(0, 0, 3);  // block row 0 stores a weight
    ri_bbcsr::encode(w, 0, img, tn, vb, 0);
    ri_gen_params::gen_fp(l.out_c, DT_BF16, l.out_fmt, int4_mag(l), par);
    ri_gen_params::gen_scales(l, ri_gen_params::SC_NORMAL, 0, sct);
    l.wt_tiles = tn;
    l.wt_val_bytes = vb;
    void'(run_cmd4(m, l, m.cons, img, par, sct, 0, end_a, 0, 1));
    // element poison as expected, then per 64-bit lane (a lane's poison is the OR of its
    // elements: the outputs of one lane may belong to several channels)
    for (int c = 0; c < l.out_c; c++) begin
      bit present = 0;
      if (c < 4)
        for (int k = 0; k < l.kdim(); k++) begin
          if (dt == DT_INT8) begin
            for (int r = 0; r < 4; r++) if (w.nz(r, k)) present = 1;
          end else if (w.nz(c, k)) present = 1;
        end
      for (int p = 0; p < l.pixels(); p++) begin
        longint oa = l.out_base + (p / l.out_w) * l.out_row_pitch +
                     (p % l.out_w) * l.out_pix_pitch + c * l.eout();
        if (!exp_l.exists(oa >> 3)) exp_l[oa >> 3] = 0;
        if (present) exp_l[oa >> 3] = 1;
      end
    end
    for (int c = 0; c < l.out_c; c++)
      for (int p = 0; p < l.pixels(); p++) begin
        longint oa = l.out_base + (p / l.out_w) * l.out_row_pitch +
                     (p % l.out_w) * l.out_pix_pitch + c * l.eout();
        if (m.spm_pois[oa] != exp_l[oa >> 3] && ++nbad <= 5)
          ri_log::error($sformatf("INT4 poison: channel %0d pixel %0d poison %0d, expected %0d",
                                  c, p, m.spm_pois[oa], exp_l[oa >> 3]));
        npois += m.spm_pois[oa];
      end
    foreach (exp_l[ln]) if (!exp_l[ln]) nclean++;
    if (m.exp_cpl[$].rec.status != CPL_POISONED || npois == 0 || nclean == 0)
      ri_log::error($sformatf("INT4 poison: status %0d, %0d poisoned outputs",
                              m.exp_cpl[$].rec.status, npois));
    ri_log::info($sformatf("INT4 poison %s: %0d poisoned outputs, %0d clean lanes, %0d wrong",
                           l.sprint(), npois, nclean, nbad));
  endfunction

  // INT4 band streaming in the model: a convolution run resident, then the same operands
  // as a band-streaming command (input copied to external memory, scale table, weights
  // and parameters resident); every output element the bands store must equal the
  // resident output.
  function automatic bit run_int4_band(ri_ref_model m, int dt, int kind);
    ri_gen_layer  g = new();
    ri_layer      l;
    ri_layer      lb;
    ri_wmat       w;
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned sct[];
    byte unsigned ro[];
    int           tn;
    int           vb;
    int           end_a;
    int           i = m.cons;
    int           nbad = 0;
    longint       ei = 40'h90_0000_0000;
    longint       eo = 40'h91_0000_0000;
    bit [DESC_BITS-1:0] d;
    g.max_hw = 8;
    g.max_c = 24;
    g.max_m = 12;
    g.fix_mode = MODE_CONV;
    g.fix_k = 3;
    g.fix_pad = 1;
    g.fix_stride = 1;
    g.fix_dil = 1;
    g.dtype = dt;
    g.out_fmt = $urandom_range(1);
    g.wt_int4 = 1;
    g.fix_act = ACT_NONE;
    void'(g.draw(l));
    w = ri_gen_wmat::gen(l.out_c, 9, l.cp(), l.in_c, 0, ri_gen_wmat::SP_RAND50, 0, 0, 1);
    ri_bbcsr::encode(w, 0, img, tn, vb, 0);
    ri_gen_params::gen_fp(l.out_c, DT_BF16, l.out_fmt, int4_mag(l), par);
    ri_gen_params::gen_scales(l, ri_gen_params::SC_NEG, 0, sct);
    l.wt_tiles = tn;
    l.wt_val_bytes = vb;
    if (!run_cmd4(m, l, i, img, par, sct, 0, end_a)) return 0;
    // the resident output, element by element
    ro = new[l.out_h * l.out_w * l.out_c * l.eout()];
    foreach (ro[j]) begin
      int e = j % l.eout();
      int c = (j / l.eout()) % l.out_c;
      int p = j / l.eout() / l.out_c;
      ro[j] = m.spm[l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) * l.out_pix_pitch +
                    c * l.eout() + e];
    end
    // the same layer streamed in bands
    lb = new();
    lb.from_bits(l.to_bits());
    g.band_kind = kind;
    g.min_bands = 2;
    g.make_band(lb);
    begin
      int nx = end_a;
      g.place_bufs(lb, nx);
      if (nx > CFG.SPM_BYTES) begin
        ri_log::info("INT4 band case does not fit the scratchpad: skipped");
        return 0;
      end
    end
    // the buffers hold defined data before the command (as a test loads them first): a
    // band row may fill a 64-bit lane in part
    for (longint a = lb.ib(0); a < lb.ib(2); a++) begin
      m.spm[a] = 8'($urandom);
      m.spm_def[a] = 1;
      m.spm_pois[a] = 0;
    end
    for (longint a = lb.ob(0); a < lb.ob(2); a++) begin
      m.spm[a] = 8'($urandom);
      m.spm_def[a] = 1;
      m.spm_pois[a] = 0;
    end
    lb.ext_in = ei + g.ext_in_off;
    lb.ext_out = eo + g.ext_out_off;
    for (int y = 0; y < l.in_h; y++)
      for (int j = 0; j < l.in_row_pitch; j++)
        m.ext.wr(lb.ext_in + y * l.in_row_pitch + j, m.spm[l.in_base + y * l.in_row_pitch + j], 0);
    i = m.cons;
    lb.tag = i;
    d = lb.to_bits();
    for (int j = 0; j < DESC_BYTES; j++) m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
    m.doorbell((i + 1) & 16'hFFFF);
    if (m.exp_cpl[$].rec.status != CPL_OK) begin
      ri_log::error($sformatf("INT4 band layer: status %0d class %0d code %04h (%s)",
                              m.exp_cpl[$].rec.status, m.exp_cpl[$].rec.err_class,
                              m.exp_cpl[$].rec.err_info[15:0], lb.sprint()));
      return 0;
    end
    foreach (ro[j]) begin
      int e = j % l.eout();
      int c = (j / l.eout()) % l.out_c;
      int p = j / l.eout() / l.out_c;
      longint unsigned a = lb.ext_out + (p / l.out_w) * lb.out_row_pitch +
                           (p % l.out_w) * lb.out_pix_pitch + c * l.eout() + e;
      if (!m.exp_wr.exists(a) || m.exp_wr[a] != ro[j])
        if (++nbad <= 5)
          ri_log::error($sformatf("INT4 band layer: pixel %0d channel %0d byte %0d: %s %02h%s%02h",
                                  p, c, e, "band", m.exp_wr.exists(a) ? m.exp_wr[a] : 8'hXX,
                                  ", resident ", ro[j]));
    end
    ri_log::info($sformatf("INT4 band layer %s: %0d output bytes, %0d differ from the resident run",
                           lb.sprint(), ro.size(), nbad));
    return nbad == 0;
  endfunction

  initial run_model();
endmodule
