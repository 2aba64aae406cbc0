// ri_tb_cmn_sync: ri_sync with 2 and 3 stages. o_q must be i_d delayed by exactly STAGES
// rising edges, and zero while in reset.
module ri_tb_cmn_sync (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned WIDTH = 5;

  logic             clk;
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q2;
  logic [WIDTH-1:0] q3;
  logic [WIDTH-1:0] hist[$];

  ri_sync #(.WIDTH(WIDTH), .STAGES(2)) u_s2 (.i_clk(clk), .i_rst_n(rst_n), .i_d(d), .o_q(q2));
  ri_sync #(.WIDTH(WIDTH), .STAGES(3)) u_s3 (.i_clk(clk), .i_rst_n(rst_n), .i_d(d), .o_q(q3));

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR sync @%0t: %s", $time, msg);
  endtask

  initial begin
    o_done = 1'b0;
    o_errs = 0;
    rst_n  = 1'b0;
    d      = '1;
    wait (i_run === 1'b1);
    repeat (4) @(negedge clk);
    if (q2 !== '0 || q3 !== '0) err("output not zero in reset");
    rst_n = 1'b1;
    // history holds the value sampled at each rising edge since reset, newest first
    for (int cyc = 0; cyc < 2000; cyc++) begin
      d = WIDTH'($urandom());
      @(posedge clk);
      hist.push_front(d);
      @(negedge clk);
      if (hist.size() >= 2 && q2 !== hist[1]) err($sformatf("2-stage %h expected %h", q2, hist[1]));
      if (hist.size() >= 3 && q3 !== hist[2]) err($sformatf("3-stage %h expected %h", q3, hist[2]));
      if (hist.size() < 3 && q3 !== '0) err("3-stage output before its delay");
      if (hist.size() > 4) void'(hist.pop_back());
    end
    // reset in the middle clears the chain
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (q2 !== '0 || q3 !== '0) err("reset did not clear the chain");
    o_done = 1'b1;
  end
endmodule
