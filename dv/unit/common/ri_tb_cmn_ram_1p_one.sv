// ri_tb_cmn_ram_1p_one: ri_ram_1p against an array model. Random reads, writes and idle
// cycles; read data appears one cycle after i_en & !i_we and holds until the next read
// (through idle and write cycles). Only written words are compared (no initial contents).
module ri_tb_cmn_ram_1p_one #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 32
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned AW = $clog2(DEPTH);

  logic             clk;
  logic             en;
  logic             we;
  logic [AW-1:0]    addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  ri_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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
    int               kind;
    o_done    = 1'b0;
    o_errs    = 0;
    en        = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    exp_valid = 1'b0;
    exp       = '0;
    wait (i_run === 1'b1);
    for (int n = 0; n < 6000; n++) begin
      @(negedge clk);
      if (exp_valid && rdata !== exp) begin
        o_errs++;
        if (o_errs < 20) $display("ERROR ram_1p %0dx%0d @%0t: read %h expected %h", DEPTH, WIDTH,
                                  $time, rdata, exp);
      end
      kind  = (n < DEPTH) ? 1 : $urandom_range(0, 3);  // first pass writes every word
      en    = (kind != 0);
      we    = (kind == 1);
      addr  = (n < DEPTH) ? AW'(n) : AW'($urandom_range(0, DEPTH - 1));
      wdata = rand_word();
      @(posedge clk);
      if (en && !we) begin
        exp_valid = known[addr];
        exp       = mem[addr];
      end
      if (en && we) begin
        mem[addr]   = wdata;
        known[addr] = 1'b1;
      end
    end
    o_done = 1'b1;
  end
endmodule
