// ri_tb_cmn_clk_gate: ri_clk_gate. The gated clock carries a whole high phase exactly when
// i_en (or i_test_en) was high before the rising edge; enable changes while the clock is
// high do not cut or start a pulse (no glitch). The test enable is held high once set,
// as scan holds it (the cell asserts that it opens the gate in the following cycle).
module ri_tb_cmn_clk_gate (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic clk;
  logic en;
  logic test_en;
  logic gclk;

  ri_clk_gate u_dut (.i_clk(clk), .i_en(en), .i_test_en(test_en), .o_gclk(gclk));

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR clk_gate @%0t: %s", $time, msg);
  endtask

  initial begin
    bit exp;
    o_done  = 1'b0;
    o_errs  = 0;
    en      = 1'b0;
    test_en = 1'b0;
    wait (i_run === 1'b1);
    // functional enable first, then scan mode (test enable held high, as in scan)
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      #1;
      if (gclk !== 1'b0) err("gated clock high while the clock is low");
      en      = $urandom_range(0, 1);
      test_en = (n >= 1500);
      exp     = en || test_en;
      @(posedge clk);
      #1;
      if (gclk !== exp) err($sformatf("gated clock %b, enable was %b", gclk, exp));
      // change the enable inside the high phase: the pulse must not change
      en      = $urandom_range(0, 1);
      #2;
      if (gclk !== exp) err("enable change in the high phase changed the gated clock");
    end
    o_done = 1'b1;
  end
endmodule
