// ri_tb_cmn_popcount_one: one ri_popcount width; exhaustive up to 16 bits, else random
// words of random density plus all-zero and all-one.
module ri_tb_cmn_popcount_one #(
    parameter int unsigned WIDTH = 8
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned CNT_W = $clog2(WIDTH + 1);

  logic [WIDTH-1:0] data;
  logic [CNT_W-1:0] count;

  ri_popcount #(.WIDTH(WIDTH)) u_dut (.i_data(data), .o_count(count));

  task automatic check(input logic [WIDTH-1:0] d);
    data = d;
    #1;
    if (32'(count) !== $countones(d)) begin
      o_errs++;
      if (o_errs < 20) $display("ERROR popcount W %0d: %h gives %0d", WIDTH, d, count);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] d;
    o_done = 1'b0;
    o_errs = 0;
    wait (i_run === 1'b1);
    if (WIDTH <= 16) begin
      for (int v = 0; v < (1 << WIDTH); v++) check(WIDTH'(v));
    end else begin
      check('0);
      check('1);
      for (int n = 0; n < 3000; n++) begin
        int dens;
        dens = $urandom_range(0, 100);
        for (int i = 0; i < WIDTH; i++) d[i] = ($urandom_range(0, 99) < dens);
        check(d);
      end
    end
    o_done = 1'b1;
  end
endmodule
