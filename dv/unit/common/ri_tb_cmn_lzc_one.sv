// ri_tb_cmn_lzc_one: one ri_lzc width against a reference count of zeros above the
// leading one (WIDTH for a zero input, with o_zero). Exhaustive up to 12 bits; wider
// inputs take a random leading-one position (every position equally likely, plus zero)
// with random bits below it.
module ri_tb_cmn_lzc_one #(
    parameter int unsigned WIDTH = 8
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned CNT_W = $clog2(WIDTH + 1);

  logic [WIDTH-1:0] data;
  logic [CNT_W-1:0] count;
  logic             zero;

  ri_lzc #(.WIDTH(WIDTH)) u_dut (.i_data(data), .o_count(count), .o_zero(zero));

  task automatic check(input logic [WIDTH-1:0] d);
    int exp;
    data = d;
    #1;
    exp = WIDTH;
    for (int i = 0; i < WIDTH; i++) if (d[WIDTH-1-i] && exp == WIDTH) exp = i;
    if (32'(count) !== exp || zero !== (d == '0)) begin
      o_errs++;
      if (o_errs < 20) $display("ERROR lzc W %0d: %h gives %0d zero %b, expected %0d", WIDTH, d,
                                count, zero, exp);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] d;
    int               lead;
    o_done = 1'b0;
    o_errs = 0;
    wait (i_run === 1'b1);
    if (WIDTH <= 12) begin
      for (int v = 0; v < (1 << WIDTH); v++) check(WIDTH'(v));
    end else begin
      for (int n = 0; n < 4000; n++) begin
        lead = $urandom_range(0, WIDTH);  // WIDTH: zero input
        for (int i = 0; i < WIDTH; i++) d[i] = $urandom_range(0, 1);
        for (int i = 0; i < WIDTH; i++) begin
          if (i > int'(WIDTH) - 1 - lead) d[i] = 1'b0;
          if (i == int'(WIDTH) - 1 - lead) d[i] = 1'b1;
        end
        check(d);
      end
    end
    o_done = 1'b1;
  end
endmodule
