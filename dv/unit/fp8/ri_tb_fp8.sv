// ri_tb_fp8: unit bench of the FP8 common cells and of the reference model's FP8
// functions against the independent reference ri_tb_fp8_ref.c (numerics chapter, FP8).
// +TEST=dec: ri_fp8_dec (STAGES 0, 1) on all 256 bytes of both formats. +TEST=mul:
// ri_fp8_mul (STAGES 0, 1, 2) on all 256 x 256 operand pairs of all four format pairs.
// +TEST=f2f8: ri_fp_cvt_f2f8 (STAGES 0, 1) in the three modes (E4M3, E5M2 saturating,
// E5M2 infinity) on the reference's directed inputs (every grid value and midpoint of
// both formats, one binary32 ulp either side, specials) and +N random binary32 inputs
// (half of them with exponents around the FP8 range and ties forced). The enable drops on
// random cycles: registered results must hold. +TEST=model: the model's f8bf, fmul8 and
// f2f8 on the same inputs, no RTL; +DUMP=<file> writes their results for the ml-dtypes
// cross-check (dv/py/xcheck_fp8.py). Ends with RESULT.
module ri_tb_fp8;
  import ri_tb_fp8_pkg::*;
  import "DPI-C" function shortint unsigned ri_ref8_f8bf(
    input byte unsigned v,
    input byte unsigned e5m2
  );
  import "DPI-C" function int unsigned ri_ref8_fmul8(
    input byte unsigned w,
    input byte unsigned w_e5m2,
    input byte unsigned x,
    input byte unsigned x_e5m2
  );
  import "DPI-C" function byte unsigned ri_ref8_f2f8(
    input int unsigned  a,
    input byte unsigned e5m2,
    input byte unsigned e5m2_inf
  );
  import "DPI-C" function int ri_ref8_edge_count();
  import "DPI-C" function int unsigned ri_ref8_edge(input int i);

  localparam int unsigned NINST = 6;  // instances of the widest test (f2f8)
  localparam int unsigned MAXLAT = 2;
  localparam int unsigned NDEC = 512;  // bytes x formats
  localparam int unsigned NMUL = 262144;  // weights x activations x format pairs

  logic clk = 1'b0;
  always #5 clk = ~clk;

  string                         test;
  string                         dump;
  int                            fd = 0;
  int unsigned                   nrand;
  int                            errs = 0;
  longint                        checked = 0;
  longint                        expected_checks = 0;

  // shared cell inputs
  logic                          en;
  logic        [      7:0]       in_w;
  logic                          in_wf;
  logic        [      7:0]       in_x;
  logic                          in_xf;
  logic        [     31:0]       in_a;

  logic        [      1:0][15:0] dec_res;
  logic        [      2:0][31:0] mul_res;
  logic        [NINST-1:0][ 7:0] cvt_res;

  // ---------------------------------------------------------------- cells
  for (genvar i = 0; i < 2; i++) begin : g_dec
    ri_fp8_dec #(
        .STAGES(i)
    ) u_dec (
        .i_clk (clk),
        .i_en  (en),
        .i_v   (in_w),
        .i_e5m2(in_wf),
        .o_bf  (dec_res[i])
    );
  end

  for (genvar i = 0; i < 3; i++) begin : g_mul
    ri_fp8_mul #(
        .STAGES(i)
    ) u_mul (
        .i_clk   (clk),
        .i_en    (en),
        .i_w     (in_w),
        .i_w_e5m2(in_wf),
        .i_x     (in_x),
        .i_x_e5m2(in_xf),
        .o_p     (mul_res[i])
    );
  end

  // instance i: mode i % 3 (0 E4M3, 1 E5M2 saturating, 2 E5M2 infinity), STAGES i / 3
  for (genvar i = 0; i < NINST; i++) begin : g_cvt
    ri_fp_cvt_f2f8 #(
        .STAGES(i / 3)
    ) u_cvt (
        .i_clk     (clk),
        .i_en      (en),
        .i_a       (in_a),
        .i_e5m2    ((i % 3) != 0),
        .i_e5m2_inf((i % 3) == 2),
        .o_f8      (cvt_res[i])
    );
  end

  // ---------------------------------------------------------------- vectors
  function automatic int unsigned nvec();
    case (test)
      "dec":   return NDEC;
      "mul":   return NMUL;
      default: return int'(ri_ref8_edge_count()) + nrand;
    endcase
  endfunction

  function automatic int ninst();
    case (test)
      "dec":   return 2;
      "mul":   return 3;
      default: return NINST;
    endcase
  endfunction

  function automatic int lat(input int i);
    case (test)
      "dec", "mul": return i;
      default:      return i / 3;
    endcase
  endfunction

  // random binary32: a third fully random, the rest with exponents from 2^-30 to 2^20
  // and, half the time, the bits below a random position cleared under a set bit (a tie
  // or near-tie at many grid positions)
  function automatic logic [31:0] rand_f32();
    logic        [31:0] a = $urandom();
    int unsigned        k;
    if ($urandom_range(0, 2) != 0) begin
      a[30:23] = 8'($urandom_range(97, 147));
      if ($urandom_range(0, 1) == 1) begin
        k       = $urandom_range(1, 23);
        a[22:0] = (a[22:0] & ~((23'd1 << k) - 23'd1)) | (23'd1 << (k - 1));
        if ($urandom_range(0, 3) == 0) a[22:0] = a[22:0] + 23'($urandom_range(0, 2)) - 23'd1;
      end
    end
    return a;
  endfunction

  // inputs of vector n
  task automatic set_vector(input int unsigned n);
    logic [17:0] c = 18'(n);
    in_w  = c[7:0];
    in_wf = (test == "dec") ? c[8] : c[16];
    in_x  = c[15:8];
    in_xf = c[17];
    if (test == "f2f8" || test == "model") begin
      in_a = (n < int'(ri_ref8_edge_count())) ? ri_ref8_edge(int'(n)) : rand_f32();
    end else begin
      in_a = '0;
    end
  endtask

  // expected result of instance i for the current inputs
  function automatic logic [31:0] ref_result(input int i);
    case (test)
      "dec":   return {16'h0, ri_ref8_f8bf(in_w, 8'(in_wf))};
      "mul":   return ri_ref8_fmul8(in_w, 8'(in_wf), in_x, 8'(in_xf));
      default: return {24'h0, ri_ref8_f2f8(in_a, 8'((i % 3) != 0), 8'((i % 3) == 2))};
    endcase
  endfunction

  function automatic logic [31:0] dut_result(input int i);
    case (test)
      "dec":   return {16'h0, dec_res[i]};
      "mul":   return mul_res[i];
      default: return {24'h0, cvt_res[i]};
    endcase
  endfunction

  task automatic check(input string what, input int i, input logic [31:0] got,
                       input logic [31:0] exp);
    checked++;
    if (got !== exp) begin
      errs++;
      if (errs <= 20) begin
        $display("ERROR %s %s instance %0d: w %02h(%0d) x %02h(%0d) a %08h: got %08h expected %08h",
                 test, what, i, in_w, in_wf, in_x, in_xf, in_a, got, exp);
      end
    end
  endtask

  // ---------------------------------------------------------------- cell tests
  // exp_hist[d][i]: expected result of instance i for the inputs of the d-th last enabled
  // cycle; nen counts enabled cycles.
  logic [31:0] exp_hist[MAXLAT+1][NINST];

  task automatic run_cells();
    int unsigned n = 0;
    longint      nen = 0;
    int unsigned total = nvec();
    while (n < total + MAXLAT) begin
      en = ($urandom_range(0, 7) != 0);
      if (en) begin
        if (n < total) set_vector(n);
        for (int d = MAXLAT; d > 0; d--) exp_hist[d] = exp_hist[d-1];
        for (int i = 0; i < ninst(); i++) exp_hist[0][i] = ref_result(i);
      end
      #1;
      // combinational instances follow their inputs
      for (int i = 0; i < ninst(); i++) begin
        if (lat(i) == 0 && en && n < total) begin
          check("comb", i, dut_result(i), exp_hist[0][i]);
          expected_checks++;
        end
      end
      @(posedge clk);
      if (en) begin
        nen++;
        n++;
      end
      #1;
      // a registered instance shows the inputs of its lat-th last enabled cycle, and holds
      // it while the enable is low
      for (int i = 0; i < ninst(); i++) begin
        int l = lat(i);
        if (l > 0 && nen >= l && nen - l < total) begin
          check("reg", i, dut_result(i), exp_hist[l-1][i]);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- model test
  task automatic run_model();
    int unsigned total;
    test = "dec";
    for (int unsigned n = 0; n < NDEC; n++) begin
      logic [15:0] m;
      set_vector(n);
      m = ri_fp8::f8bf(in_w, in_wf);
      check("f8bf", 0, {16'h0, m}, ref_result(0));
      check("f8f", 0, ri_fp8::f8f(in_w, in_wf), ri_fp::bf2f(16'(ref_result(0))));
      expected_checks += 2;
      if (fd != 0) $fdisplay(fd, "D %0d %02h %04h", in_wf, in_w, m);
    end
    test = "mul";
    for (int unsigned n = 0; n < NMUL; n++) begin
      logic [31:0] m;
      set_vector(n);
      m = ri_fp8::fmul8(in_w, in_wf, in_x, in_xf);
      check("fmul8", 0, m, ref_result(0));
      expected_checks++;
      if (fd != 0) $fdisplay(fd, "M %0d %0d %02h %02h %08h", in_wf, in_xf, in_w, in_x, m);
    end
    test  = "model";
    total = nvec();
    for (int unsigned n = 0; n < total; n++) begin
      logic [7:0] m[3];
      set_vector(n);
      for (int k = 0; k < 3; k++) begin
        m[k] = ri_fp8::f2f8(in_a, k != 0, k == 2);
        check("f2f8", k, {24'h0, m[k]}, ref_result(k));
        expected_checks++;
      end
      if (fd != 0) $fdisplay(fd, "C %08h %02h %02h %02h", in_a, m[0], m[1], m[2]);
    end
  endtask

  // ---------------------------------------------------------------- main
  initial begin : p_main
    en    = 1'b0;
    in_w  = '0;
    in_wf = 1'b0;
    in_x  = '0;
    in_xf = 1'b0;
    in_a  = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "mul";
    if (!$value$plusargs("N=%d", nrand)) nrand = 200000;
    if (!$value$plusargs("DUMP=%s", dump)) dump = "";
    if (test != "dec" && test != "mul" && test != "f2f8" && test != "model") begin
      $display("RESULT: FAIL unknown +TEST=%s", test);
      $finish;
    end
    if (test == "model") begin
      if (dump != "") begin
        fd = $fopen(dump, "w");
        if (fd == 0) begin
          $display("RESULT: FAIL cannot write %s", dump);
          $finish;
        end
        $fdisplay(fd, "# ri_tb_fp8 +TEST=model dump: D fmt byte bf16 | M wfmt xfmt w x prod");
        $fdisplay(fd, "# | C binary32 e4m3 e5m2_sat e5m2_inf (format 0 E4M3, 1 E5M2)");
      end
      run_model();
      if (fd != 0) $fclose(fd);
    end else begin
      run_cells();
      // every registered instance also checks each enabled cycle's vector once
      for (int i = 0; i < ninst(); i++) begin
        if (lat(i) > 0) expected_checks += nvec();
      end
    end
    $display("%s: %0d results compared (%0d due), %0d errors", test, checked, expected_checks,
             errs);
    if (checked < expected_checks || checked == 0)
      $display("RESULT: FAIL too few results compared");
    else if (errs != 0) $display("RESULT: FAIL");
    else $display("RESULT: PASS");
    $finish;
  end
endmodule
