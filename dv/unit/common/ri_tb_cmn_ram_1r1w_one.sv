// ri_tb_cmn_ram_1r1w_one: ri_ram_1r1w against an array model. Random reads and writes,
// with a bias to the same address in the same cycle (the read must return the OLD word);
// read data appears one cycle after i_re and holds until the next read.
module ri_tb_cmn_ram_1r1w_one #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 32
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned AW = $clog2(DEPTH);

  logic             clk;
  logic             re;
  logic [AW-1:0]    raddr;
  logic [WIDTH-1:0] rdata;
  logic             we;
  logic [AW-1:0]    waddr;
  logic [WIDTH-1:0] wdata;

  ri_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  logic [WIDTH-1:0] mem[DEPTH];
  bit               known[DEPTH];

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH+31:0] d;
    for (int i = 0; i < WIDTH; i += 32) d[i+:32] = $urandom();
    return d[WIDTH-1:0];
  endfunction

  initial begin
    bit               exp_valid;
    logic [WIDTH-1:0] exp;
    int unsigned      same;
    o_done    = 1'b0;
    o_errs    = 0;
    re        = 1'b0;
    we        = 1'b0;
    raddr     = '0;
    waddr     = '0;
    wdata     = '0;
    exp_valid = 1'b0;
    exp       = '0;
    same      = 0;
    wait (i_run === 1'b1);
    for (int n = 0; n < 6000; n++) begin
      @(negedge clk);
      if (exp_valid && rdata !== exp) begin
        o_errs++;
        if (o_errs < 20) $display("ERROR ram_1r1w %0dx%0d @%0t: read %h expected %h", DEPTH,
                                  WIDTH, $time, rdata, exp);
      end
      we    = (n < DEPTH) || ($urandom_range(0, 1) == 1);
      waddr = (n < DEPTH) ? AW'(n) : AW'($urandom_range(0, DEPTH - 1));
      wdata = rand_word();
      re    = (n >= DEPTH) && ($urandom_range(0, 2) != 0);
      raddr = ($urandom_range(0, 2) == 0) ? waddr : AW'($urandom_range(0, DEPTH - 1));
      @(posedge clk);
      if (re) begin
        exp_valid = known[raddr];
        exp       = mem[raddr];  // old word, the model writes after the read
        if (we && raddr == waddr && known[raddr]) same++;
      end
      if (we) begin
        mem[waddr]   = wdata;
        known[waddr] = 1'b1;
      end
    end
    if (same < 100) begin
      o_errs++;
      $display("ERROR ram_1r1w: only %0d same-address read/write cycles", same);
    end
    $display("ram_1r1w %0dx%0d: %0d same-cycle same-address reads", DEPTH, WIDTH, same);
    o_done = 1'b1;
  end
endmodule
