// ri_tb_cmn_reset_sync: ri_reset_sync with 2 and 3 stages. Assertion is asynchronous (the
// output falls with no clock edge, also while the clock is stopped); release happens on
// the STAGES-th rising edge after i_rst_n rises; i_test_en passes i_rst_n straight
// through.
module ri_tb_cmn_reset_sync (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic clk;
  logic clk_on;
  logic rst_n;
  logic test_en;
  logic o2;
  logic o3;

  ri_reset_sync #(
      .STAGES(2)
  ) u_r2 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_test_en(test_en),
      .o_rst_n  (o2)
  );
  ri_reset_sync #(
      .STAGES(3)
  ) u_r3 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_test_en(test_en),
      .o_rst_n  (o3)
  );

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    #2;
    forever begin
      #5;
      clk = clk_on ? ~clk : 1'b0;
    end
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR reset_sync @%0t: %s", $time, msg);
  endtask

  // release rst_n just after a falling edge and count rising edges until each output rises
  task automatic check_release();
    int e;
    @(negedge clk);
    rst_n = 1'b1;
    for (e = 1; e <= 4; e++) begin
      @(posedge clk);
      #1;
      if (o2 !== (e >= 2)) err($sformatf("2-stage output %b after %0d edges", o2, e));
      if (o3 !== (e >= 3)) err($sformatf("3-stage output %b after %0d edges", o3, e));
    end
  endtask

  initial begin
    o_done  = 1'b0;
    o_errs  = 0;
    clk_on  = 1'b1;
    rst_n   = 1'b1;
    test_en = 1'b0;
    wait (i_run === 1'b1);
    // power-on reset: a falling edge before the first clock edge
    #1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    if (o2 !== 1'b0 || o3 !== 1'b0) err("output high in reset");
    check_release();
    for (int n = 0; n < 20; n++) begin
      // assert at a random point of the cycle: output falls at once
      repeat ($urandom_range(1, 5)) @(posedge clk);
      #($urandom_range(1, 8));
      rst_n = 1'b0;
      #1;
      if (o2 !== 1'b0 || o3 !== 1'b0) err("assertion not asynchronous");
      repeat ($urandom_range(0, 3)) @(posedge clk);
      check_release();
    end
    // a reset pulse while the clock is stopped is still caught
    @(negedge clk);
    clk_on = 1'b0;
    #20;
    rst_n = 1'b0;
    #3;
    rst_n = 1'b1;
    #3;
    if (o2 !== 1'b0 || o3 !== 1'b0) err("reset pulse without clock not caught");
    clk_on = 1'b1;
    // the clock restarts low; count edges from here
    for (int e = 1; e <= 4; e++) begin
      @(posedge clk);
      #1;
      if (o2 !== (e >= 2)) err($sformatf("after stopped clock: 2-stage %b at edge %0d", o2, e));
      if (o3 !== (e >= 3)) err($sformatf("after stopped clock: 3-stage %b at edge %0d", o3, e));
    end
    // test enable: pass-through
    test_en = 1'b1;
    for (int n = 0; n < 20; n++) begin
      #($urandom_range(1, 9));
      rst_n = $urandom_range(0, 1);
      #1;
      if (o2 !== rst_n || o3 !== rst_n) err("test enable does not pass the reset through");
    end
    o_done = 1'b1;
  end
endmodule
