// ri_tb_vpp_mul: unit bench of the lane multiplier (ri_vpp_mul), shared by the integer
// requantization product and the binary32 scaling. Every cycle one row enters, INT8 or
// binary32 at random, with random operands (for binary32, special and boundary values
// among them: zero, subnormal, infinity, NaN, exponents near overflow and the flush
// limit, short significands whose products are exact ties). Expected: an INT8 row's result is the exact signed 64-bit product a * mult
// computed by the bench; a binary32 row's result, in [31:0], equals the common cell
// ri_fp32_mul (STAGES = 3) fed with the same operands in the same cycle (an independent
// implementation of fmul). Some cycles hold the enables low (a bubble): the results must
// not move. Ends with RESULT.
module ri_tb_vpp_mul;

  localparam int unsigned LAT = 3;
  localparam int unsigned N = 20000;

  logic        clk = 1'b0;
  logic [ 2:0] en;
  logic        fp;
  logic [31:0] a;
  logic [31:0] f;
  logic [31:0] m;
  logic [63:0] res;
  logic [31:0] ref_prod;
  int          errs = 0;
  int          n_int = 0;
  int          n_fp = 0;
  int          n_spec = 0;
  int          n_tie = 0;

  always #1 clk = !clk;

  ri_vpp_mul u_dut (
      .i_clk(clk),
      .i_en (en),
      .i_fp (fp),
      .i_a  (a),
      .i_f  (f),
      .i_m  (m),
      .o_res(res)
  );

  // The reference multiplier runs on every cycle the DUT's first stage loads.
  ri_fp32_mul #(
      .STAGES(3)
  ) u_ref (
      .i_clk (clk),
      .i_en  (en[0]),
      .i_a   (f),
      .i_b   (m),
      .o_prod(ref_prod)
  );

  // A binary32 operand: random, or one of the special and boundary classes.
  function automatic logic [31:0] rand_f32();
    logic [31:0] v;
    v = $urandom();
    unique case ($urandom_range(
        9
    ))
      0: v[30:23] = 8'h00;  // zero or subnormal
      1: v[30:0] = 31'h0;  // signed zero
      2: v[30:0] = {8'hFF, 23'h0};  // infinity
      3: v[30:23] = 8'hFF;  // NaN (or infinity)
      4: v[30:23] = 8'(8'd190 + 8'($urandom_range(64)));  // large: products overflow
      5: v[30:23] = 8'($urandom_range(70));  // small: products flush
      6: v[22:0] = 23'h7FFFFF;  // rounding carries into the exponent
      7, 8: v[10:0] = '0;  // 13 significant bits: exact ties for the rounding
      default: ;
    endcase
    return v;
  endfunction

  // Rows in the three registers, newest first: kind and exact integer product.
  logic [LAT-1:0]       pipe_fp;
  logic [LAT-1:0][63:0] pipe_int;
  int                   loads = 0;

  initial begin
    int          seed;
    logic [63:0] prev;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    en = '0;
    fp = 1'b0;
    a  = '0;
    f  = '0;
    m  = '0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < N; i++) begin
      // Every stage advances together, as in the lane when rows follow each other; a
      // cycle without a row holds every register.
      en = {3{$urandom_range(7) != 0}};
      fp = $urandom_range(1);
      a  = $urandom();
      f  = rand_f32();
      m  = fp ? rand_f32() : $urandom();
      if ($urandom_range(15) == 0) a = 32'h8000_0000;
      if (!fp && $urandom_range(15) == 0) m = 32'h8000_0000;
      prev = res;
      if (en[0]) begin
        pipe_fp  = {pipe_fp[LAT-2:0], fp};
        pipe_int = {pipe_int[LAT-2:0], 64'($signed(a) * $signed(m))};
        loads++;
      end
      @(negedge clk);  // the registers loaded at the posedge between
      if (!en[0]) begin
        if (res !== prev) begin
          errs++;
          $display("ERROR result changed without an enable");
        end
      end else if (loads >= LAT) begin
        // An exact tie (guard set, sticky clear) in the product of the row one register
        // behind (the reference's product register): rounds to even.
        if (pipe_fp[1] && (u_ref.pr_q.prod[47] ? (u_ref.pr_q.prod[23:0] == 24'h80_0000)
                                               : (u_ref.pr_q.prod[22:0] == 23'h40_0000))) begin
          n_tie++;
        end
        if (pipe_fp[LAT-1]) begin
          n_fp++;
          if (ref_prod[30:23] == 8'hFF || ref_prod[30:0] == '0) n_spec++;
          if (res[31:0] !== ref_prod) begin
            errs++;
            if (errs < 10) $display("ERROR binary32 row: %h, expected %h", res[31:0], ref_prod);
          end
        end else begin
          n_int++;
          if (res !== pipe_int[LAT-1]) begin
            errs++;
            if (errs < 10) $display("ERROR INT8 row: %h, expected %h", res, pipe_int[LAT-1]);
          end
        end
      end
    end
    $display("rows: INT8 %0d, binary32 %0d (%0d zero, infinite or NaN results, %0d ties)", n_int,
             n_fp, n_spec, n_tie);
    if (n_int < N / 4 || n_fp < N / 4 || n_spec == 0 || n_tie < 10) begin
      errs++;
      $display("ERROR too few rows of a kind");
    end
    if (errs != 0) $display("RESULT: FAIL (%0d errors)", errs);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
