// ri_tb_fp: unit bench of the floating-point common cells against the independent
// reference ri_tb_fp_ref.c (numerics chapter, Binary32 operations). Every cell is fed a
// new operand pair each cycle (enable held high) from a generator biased towards the
// special classes (zeros, subnormals, infinities, NaN, exponents at the range ends,
// near-cancellation, rounding ties); its result is compared STAGES cycles later.
// Cells: ri_fp32_add and ri_fp32_mul (STAGES 1, 2, 3), ri_bf16_mul (STAGES 0, 1, 2),
// ri_fp_cvt_i2f and ri_fp_cvt_f2i (STAGES 1, 2), ri_fp_cvt_f2bf (STAGES 0, 1).
// +TEST=fadd | fmul | bmul | i2f | f2i | f2bf selects the cell; +N=<vectors per instance>.
// Ends with RESULT.
module ri_tb_fp;
  import "DPI-C" function int unsigned ri_ref_fadd(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned ri_ref_bmul(input shortint unsigned w,
                                                   input shortint unsigned x);
  import "DPI-C" function int unsigned ri_ref_fmul(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned ri_ref_i2f(input int a);
  import "DPI-C" function int ri_ref_f2i(input int unsigned a);
  import "DPI-C" function shortint unsigned ri_ref_f2bf(input int unsigned a);

  localparam int unsigned NINST = 3;
  localparam int unsigned MAXLAT = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  string       test;
  int unsigned nvec;
  int          errs = 0;
  longint      checked = 0;

  logic [NINST-1:0][31:0] a_in;
  logic [NINST-1:0][31:0] b_in;
  logic [NINST-1:0][31:0] g_res_add;
  logic [NINST-1:0][31:0] g_res_mul;
  logic [NINST-1:0][31:0] g_res_fmul;
  logic [NINST-1:0][31:0] g_res_i2f;
  logic [NINST-1:0][31:0] g_res_f2i;
  logic [NINST-1:0][15:0] g_res_f2bf;

  // ---------------------------------------------------------------- operand generator
  function automatic logic [7:0] pick_exp();
    int unsigned r = $urandom_range(0, 15);
    case (r)
      0: return 8'd0;
      1: return 8'd1;
      2: return 8'd2;
      3: return 8'd254;
      4: return 8'd255;
      5: return 8'($urandom_range(120, 135));
      6: return 8'($urandom_range(60, 70));
      7: return 8'($urandom_range(190, 200));
      default: return 8'($urandom_range(1, 254));
    endcase
  endfunction

  function automatic logic [22:0] pick_man();
    int unsigned r = $urandom_range(0, 7);
    case (r)
      0: return 23'd0;
      1: return 23'h7FFFFF;
      2: return 23'd1;
      3: return 23'h400000;
      default: return 23'($urandom());
    endcase
  endfunction

  function automatic logic [31:0] pick_f32();
    return {1'($urandom()), pick_exp(), pick_man()};
  endfunction

  // a second operand related to the first: near cancellation, close exponents, ties
  function automatic logic [31:0] pick_rel(input logic [31:0] a);
    logic [31:0] b;
    int unsigned r = $urandom_range(0, 7);
    case (r)
      0: b = {~a[31], a[30:0]};
      1: b = {~a[31], a[30:0] + 31'($urandom_range(0, 3)) - 31'd1};
      2: b = {1'($urandom()), 8'(a[30:23] + 8'($urandom_range(0, 50)) - 8'd25), pick_man()};
      3: b = {1'($urandom()), 8'(a[30:23] - 8'd24), 23'h0};
      4: b = {1'($urandom()), 8'(a[30:23] - 8'd25), pick_man()};
      default: b = pick_f32();
    endcase
    return b;
  endfunction

  function automatic logic [15:0] pick_bf16();
    logic [31:0] f = pick_f32();
    return f[31:16];
  endfunction

  // ---------------------------------------------------------------- cells
  for (genvar i = 0; i < NINST; i++) begin : g_add
    ri_fp32_add #(
        .STAGES(i + 1)
    ) u_add (
        .i_clk(clk),
        .i_en (1'b1),
        .i_a  (a_in[i]),
        .i_b  (b_in[i]),
        .o_sum(g_res_add[i])
    );
  end

  for (genvar i = 0; i < NINST; i++) begin : g_mul
    ri_bf16_mul #(
        .STAGES(i)
    ) u_mul (
        .i_clk(clk),
        .i_en (1'b1),
        .i_w  (a_in[i][15:0]),
        .i_x  (b_in[i][15:0]),
        .o_p  (g_res_mul[i])
    );
  end

  for (genvar i = 0; i < NINST; i++) begin : g_cvt
    ri_fp32_mul #(
        .STAGES(i + 1)
    ) u_fmul (
        .i_clk (clk),
        .i_en  (1'b1),
        .i_a   (a_in[i]),
        .i_b   (b_in[i]),
        .o_prod(g_res_fmul[i])
    );
    ri_fp_cvt_i2f #(
        .STAGES((i < 1) ? 1 : 2)
    ) u_i2f (
        .i_clk(clk),
        .i_en (1'b1),
        .i_a  (a_in[i]),
        .o_f  (g_res_i2f[i])
    );
    ri_fp_cvt_f2i #(
        .STAGES((i < 1) ? 1 : 2)
    ) u_f2i (
        .i_clk(clk),
        .i_en (1'b1),
        .i_a  (a_in[i]),
        .o_i  (g_res_f2i[i])
    );
    ri_fp_cvt_f2bf #(
        .STAGES((i < 1) ? 0 : 1)
    ) u_f2bf (
        .i_clk(clk),
        .i_en (1'b1),
        .i_a  (a_in[i]),
        .o_bf (g_res_f2bf[i])
    );
  end

  // pipeline depth of instance i: the cells support different STAGES ranges
  function automatic int lat(input int i);
    case (test)
      "bmul":       return i;
      "i2f", "f2i": return (i < 1) ? 1 : 2;
      "f2bf":       return (i < 1) ? 0 : 1;
      default:      return i + 1;
    endcase
  endfunction

  function automatic logic [31:0] result(input int i);
    case (test)
      "fadd":  return g_res_add[i];
      "bmul":  return g_res_mul[i];
      "fmul":  return g_res_fmul[i];
      "i2f":   return g_res_i2f[i];
      "f2i":   return g_res_f2i[i];
      default: return {16'h0, g_res_f2bf[i]};
    endcase
  endfunction

  // ---------------------------------------------------------------- stimulus and check
  // exp_hist[i][d] is the expected result of instance i for the operands of d cycles ago.
  logic [31:0] exp_hist[NINST][MAXLAT+1];
  int          valid_hist[NINST];

  initial begin : p_main
    if (!$value$plusargs("TEST=%s", test)) test = "fadd";
    if (!$value$plusargs("N=%d", nvec)) nvec = 200000;
    if (test != "fadd" && test != "bmul" && test != "fmul" && test != "i2f" && test != "f2i"
        && test != "f2bf") begin
      $display("RESULT: FAIL unknown +TEST=%s", test);
      $finish;
    end
    foreach (valid_hist[i]) valid_hist[i] = 0;
    for (int unsigned n = 0; n < nvec + MAXLAT + 1; n++) begin
      // present new operands and record their expected results
      for (int i = 0; i < NINST; i++) begin
        logic [31:0] a;
        logic [31:0] b;
        logic [31:0] e;
        if (test == "fadd") begin
          a = pick_f32();
          b = pick_rel(a);
          e = ri_ref_fadd(a, b);
        end else if (test == "fmul") begin
          a = pick_f32();
          b = pick_f32();
          // products near the range ends: exponents that sum to about 127 +- 150
          if ($urandom_range(0, 3) == 0) b[30:23] = 8'(9'd254 - {1'b0, a[30:23]}
                                                         + 9'($urandom_range(0, 6)) - 9'd3);
          e = ri_ref_fmul(a, b);
        end else if (test == "i2f") begin
          a = ($urandom_range(0, 3) == 0) ? 32'($signed($urandom_range(0, 4000)) - 2000)
                                          : $urandom() >> $urandom_range(0, 31);
          if ($urandom_range(0, 1) == 1) a = -a;
          b = '0;
          e = ri_ref_i2f(a);
        end else if (test == "f2i") begin
          a = pick_f32();
          // magnitudes around 2^-2 .. 2^32, ties at half integers
          if ($urandom_range(0, 1) == 1) a[30:23] = 8'($urandom_range(125, 159));
          if ($urandom_range(0, 5) == 0) a[15:0] = 16'h0;
          b = '0;
          e = ri_ref_f2i(a);
        end else if (test == "f2bf") begin
          a = pick_f32();
          if ($urandom_range(0, 3) == 0) a[15:0] = 16'h8000;  // ties
          b = '0;
          e = {16'h0, ri_ref_f2bf(a)};
        end else begin
          a = {16'h0, pick_bf16()};
          b = {16'h0, ($urandom_range(0, 3) == 0) ? a[15:0] ^ 16'h8000 : pick_bf16()};
          e = ri_ref_bmul(a[15:0], b[15:0]);
        end
        a_in[i] = a;
        b_in[i] = b;
        for (int d = MAXLAT; d > 0; d--) exp_hist[i][d] = exp_hist[i][d-1];
        exp_hist[i][0] = e;
      end
      #1;
      // combinational instances (bmul STAGES 0) are checked in the same cycle
      for (int i = 0; i < NINST; i++) begin
        logic [31:0] got;
        got = result(i);
        if (lat(i) == 0 && n < nvec) check(i, got, exp_hist[i][0]);
      end
      @(posedge clk);
      #1;
      for (int i = 0; i < NINST; i++) begin
        logic [31:0] got;
        int l;
        got = result(i);
        l = lat(i);
        if (l > 0 && n + 1 >= l && n + 1 - l < nvec) check(i, got, exp_hist[i][l - 1]);
      end
    end
    $display("%s: %0d results compared, %0d errors", test, checked, errs);
    if (checked < longint'(nvec) * NINST - 8) $display("RESULT: FAIL too few results compared");
    else if (errs != 0) $display("RESULT: FAIL");
    else $display("RESULT: PASS");
    $finish;
  end

  task automatic check(input int i, input logic [31:0] got, input logic [31:0] exp);
    checked++;
    if (got !== exp) begin
      errs++;
      if (errs <= 20)
        $display("ERROR %s instance %0d: got %08h expected %08h", test, i, got, exp);
    end
  endtask
endmodule
